# ==============================================================================
# test_forced_mode.py : FM_MODE writes, refusals and the forced burst mode
# ==============================================================================

import contextlib
import io
import os
import tempfile
import unittest

from cpd_model import regs
from cpd_model import top


def scenario(build, bursts, folder="unused"):
    case = {"name": "fm-test", "build": build, "bursts": bursts,
            "link": {"ns": 6.0, "nb": 0.02, "pulse_width": 0.6}}
    return top.Scenario(case, folder)


class FmModeTest(unittest.TestCase):

    def test_refused_write_keeps_value(self):
        writes, value = regs.fm_mode_writes([(3, 1, 5)], 64)
        self.assertEqual(writes, [(regs.fm_mode_word(3, 1, 5), regs.SLVERR)])
        self.assertEqual(value, regs.FM_MODE_RESET)

        writes, value = regs.fm_mode_writes([(1, 0, 7), (3, 2, 2), (0, 3, 1)], 64)
        self.assertEqual([resp for _, resp in writes], [regs.OKAY, regs.SLVERR, regs.SLVERR])
        self.assertEqual(regs.fm_mode_fields(value), (1, 0, 7))

        writes, value = regs.fm_mode_writes([(3, 1, 128)], 128)
        self.assertEqual(writes[0][1], regs.OKAY)
        self.assertEqual(regs.fm_mode_fields(value), (3, 1, 128))

    def test_burst_plan(self):
        # refused first write leaves the reset value, M=16 at rate 2/3, one codeword
        model = scenario("max_m_64", [
            {"m_code": 0, "rate_code": 2, "codewords": 1, "forced_mode": [3, 0, 9]},
            {"m_code": 1, "rate_code": 0, "codewords": 2, "forced_mode": [1, 0, 2]},
            {"m_code": 2, "rate_code": 1, "codewords": 1},
            {"m_code": 1, "rate_code": 0, "codewords": 2, "forced_mode": [3, 1, 4]},
            {"m_code": 2, "rate_code": 1, "codewords": 3,
             "forced_mode": [[2, 1, 3], [1, 3, 1]]},
        ])
        plan = model.forced_plan(model.bursts)
        self.assertEqual(plan[0][1], (0, 2, 1))
        self.assertEqual(plan[0][0][0][1], regs.SLVERR)
        self.assertEqual(plan[1][1], (1, 0, 2))
        self.assertIsNone(plan[2])
        self.assertEqual(plan[3], ([(regs.fm_mode_word(3, 1, 4), regs.SLVERR)], (1, 0, 2)))
        self.assertEqual([resp for _, resp in plan[4][0]], [regs.OKAY, regs.SLVERR])
        self.assertEqual(plan[4][1], (2, 1, 3))

        # the same M=128 write is taken by the default build
        model = scenario("default", [
            {"m_code": 3, "rate_code": 1, "codewords": 1, "forced_mode": [3, 1, 1]}])
        self.assertEqual(model.forced_plan(model.bursts)[0][1], (3, 1, 1))

    def test_refused_burst_runs_old_mode(self):
        # The second burst asks for M=128 over a header in error. Its write is
        # refused, so it runs in the mode of the first and gives a codeword.
        with tempfile.TemporaryDirectory() as folder:
            model = scenario("max_m_64", [
                {"m_code": 0, "rate_code": 1, "codewords": 1, "forced_mode": [0, 1, 1]},
                {"m_code": 0, "rate_code": 1, "codewords": 1, "forced_mode": [3, 0, 4],
                 "header_flip": [2, 9], "gap_slots": 2000},
            ], folder)
            with contextlib.redirect_stdout(io.StringIO()):
                model.run()
            with open(os.path.join(folder, "cmd.txt")) as handle:
                cmds = handle.read().split("\n")
            self.assertIn("wr 020 00000004 0", cmds)
            refused = cmds.index("wr 020 00000033 2")
            self.assertEqual(cmds[refused + 1:refused + 3],
                             ["rd 00c 00000001 00000001 0", "wr 00c 00000001 0"])
            records = [line for line in model.log if line.startswith("record")]
            self.assertEqual(len(records), 2)
            self.assertTrue(records[1].startswith("record burst 1 cw 0: crc 1"))


if __name__ == "__main__":
    unittest.main()
