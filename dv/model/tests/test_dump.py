# ==============================================================================
# test_dump.py : SISO case directory format
# ==============================================================================

import os
import tempfile
import unittest

import numpy as np

import dump_dec_case
from cpd_model import channel
from cpd_model import code
from cpd_model import decoder


def read_lines(path):
    with open(path) as handle:
        return handle.read().split("\n")[:-1]


class DumpTest(unittest.TestCase):

    def test_case_files(self):
        with tempfile.TemporaryDirectory() as folder:
            dump_dec_case.main(["case", "--out", folder, "--name", "m16r12_t", "--m", "16",
                                "--rate", "1/2", "--ns", "2.0", "--nb", "0.05",
                                "--iterations", "4", "--early-stop", "1",
                                "--seed", "m16r12_ns2_a"])
            path = os.path.join(folder, "m16r12_t")
            self.assertEqual(read_lines(os.path.join(path, "mode.txt")),
                             ["m_code 0", "rate 1", "iterations 4", "early_stop 1"])
            metric = [int(x, 16) for x in read_lines(os.path.join(path, "metric.hex"))]
            self.assertEqual(metric, channel.ideal_metric(2.0, 0.05).tolist())

            # counts back to symbols, then the first inner phase again
            lines = read_lines(os.path.join(path, "counts.hex"))
            self.assertEqual(len(lines), 9600)
            self.assertTrue(all(len(x) == 32 for x in lines))
            words = np.array([[(int(x, 16) >> (4 * j)) & 15 for j in range(32)] for x in lines],
                             dtype=np.uint8).reshape(16, 600, 32)
            counts = channel.unpack_count_slots(words, 0)
            res = decoder.decode(counts[None], metric, 0, 1, iterations=4, early_stop=True,
                                 record=True)
            inner = [int(x, 16) for x in read_lines(os.path.join(path, "inner_out_1.hex"))]
            self.assertEqual(len(inner), code.CW_BITS)
            expect = (res["inner_out"][0][0] & 0x3F).tolist()
            self.assertEqual(inner, expect)

            # one more inner phase than outer phases when early stopping ends the decode
            done = int(res["iterations"][0])
            names = os.listdir(path)
            self.assertEqual(sum(n.startswith("outer_out_") for n in names), done)
            self.assertEqual(sum(n.startswith("inner_out_") for n in names),
                             min(done + 1, 4) if res["early"][0] else done)
            self.assertEqual(read_lines(os.path.join(path, "crc_%d.txt" % done)),
                             ["%d" % int(res["crc_ok"][0])])
            dec = read_lines(os.path.join(path, "dec_1.hex"))
            self.assertEqual(len(dec), 175)
            bits = [(int(dec[t // 64], 16) >> (t % 64)) & 1 for t in range(code.steps_of(1))]
            self.assertEqual(bits[:code.k_of(1) + 32], res["dec"][0][0][:code.k_of(1) + 32].tolist())
            self.assertEqual(sum(bits[code.k_of(1) + 32:]), 0)
            data = read_lines(os.path.join(path, "data.hex"))
            self.assertEqual(len(data), 131)
            self.assertEqual(data, ["%016x" % w for w in decoder.pack_words(res["data"][0], 131)])
            self.assertEqual(len(read_lines(os.path.join(path, "user.hex"))), 131)

    def test_named_seed(self):
        self.assertEqual(dump_dec_case.seed_of("m16r23_ns2_a"), dump_dec_case.seed_of("m16r23_ns2_a"))
        self.assertNotEqual(dump_dec_case.seed_of("m16r23_ns2_a"), dump_dec_case.seed_of("m16r23_ns2_b"))


if __name__ == "__main__":
    unittest.main()
