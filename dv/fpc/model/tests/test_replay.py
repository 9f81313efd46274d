# ==============================================================================
# test_replay.py : replay exit codes, line compare and interrupt windows
# ==============================================================================

import contextlib
import io
import os
import tempfile
import unittest

from cpd_fpc_model import regs
from cpd_fpc_model.replay import compare_irq, main, replay

TRACE = """R 0 4
T 0 1
W 10 014 000000ff f
W 20 018 00000010 3
W 30 00c 00000001 1
S 100 10 10 10 10
W 150 008 00000001 1
S 228 10 10 10 10
W 229 008 00000001 1
E 400
"""


class ReplayTest(unittest.TestCase):

    def setUp(self):
        self.folder = tempfile.TemporaryDirectory()
        self.trace = self.path("trace.txt", TRACE)
        self.expected = os.path.join(self.folder.name, "expected.txt")
        replay(self.trace, os.devnull, self.expected, out=io.StringIO())
        with open(self.expected, encoding="ascii") as handle:
            self.lines = handle.read().splitlines()

    def tearDown(self):
        self.folder.cleanup()

    def path(self, name, text):
        path = os.path.join(self.folder.name, name)
        with open(path, "w", encoding="ascii") as handle:
            handle.write(text)
        return path

    def run_main(self, trace, observed):
        with io.StringIO() as sink:
            with contextlib.redirect_stdout(sink), contextlib.redirect_stderr(sink):
                return main(["--trace", trace, "--observed", observed])

    def test_expected_lines(self):
        timed = [line for line in self.lines if not line.startswith("Q")]
        # the commit of cycle 150 is taken by the front at the tick of 228,
        # which still runs under the reset set, so the commit of 229 is refused
        self.assertEqual(timed, ["F 160 0010 0000", "O 162 0010 0000", "I 231 1",
                                 "F 288 0010 0000", "O 290 0010 0000"])
        self.assertIn(f"Q 010 {1 << regs.ST_COMMIT_PENDING | 1 << regs.ST_COMMIT_REFUSED:08x} 0",
                      self.lines)

    def test_self_compare_passes(self):
        self.assertEqual(self.run_main(self.trace, self.expected), 0)

    def test_changed_line_fails(self):
        observed = self.path("observed.txt", "\n".join(
            line.replace("F 288 0010", "F 289 0010") for line in self.lines) + "\n")
        self.assertEqual(self.run_main(self.trace, observed), 1)

    def test_missing_read_fails(self):
        observed = self.path("observed.txt", "\n".join(
            line for line in self.lines if not line.startswith("Q 040")) + "\n")
        self.assertEqual(self.run_main(self.trace, observed), 1)

    def test_unparsed_line_fails(self):
        observed = self.path("observed.txt", "\n".join(self.lines + ["F 12"]) + "\n")
        self.assertEqual(self.run_main(self.trace, observed), 2)
        trace = self.path("bad.txt", TRACE.replace("S 228", "S 2x8"))
        self.assertEqual(self.run_main(trace, self.expected), 2)

    def test_empty_or_missing_files_fail(self):
        self.assertEqual(self.run_main(self.path("empty.txt", ""), self.expected), 2)
        self.assertEqual(self.run_main(self.trace, os.path.join(self.folder.name, "none")), 2)
        self.assertEqual(self.run_main(self.path("open.txt", TRACE.replace("E 400\n", "")),
                                       self.expected), 2)

    def test_irq_windows(self):
        segments = [(164, None), (226, 1), (300, 0)]
        self.assertEqual(compare_irq(segments, [(170, 1), (300, 0)], 400), [])
        self.assertEqual(compare_irq(segments, [(226, 1), (300, 0)], 400), [])
        self.assertEqual(len(compare_irq(segments, [(227, 1), (300, 0)], 400)), 1)
        self.assertEqual(len(compare_irq(segments, [(170, 1)], 400)), 1)
        self.assertEqual(len(compare_irq(segments, [(100, 1), (300, 0)], 400)), 1)


if __name__ == "__main__":
    unittest.main()
