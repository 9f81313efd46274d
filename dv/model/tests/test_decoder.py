# ==============================================================================
# test_decoder.py : end-to-end decode, early stopping and count words
# ==============================================================================

import unittest

import numpy as np

from cpd_model import channel
from cpd_model import code
from cpd_model import decoder


def transmit(m_code, rate_code, batch, ns, nb, seed):
    rng = np.random.default_rng(seed)
    user = code.random_user_bits(rng, rate_code, batch)
    values = np.stack([code.encode_codeword(u, m_code, rate_code) for u in user])
    if ns is None:
        counts = np.zeros(values.shape + (code.m_of(m_code),), dtype=np.uint8)
        np.put_along_axis(counts, values[..., None], 3, axis=-1)
        metric = channel.ideal_metric(3.0, 0.05)
    else:
        counts = channel.slot_counts(values, m_code, ns, nb, rng)
        metric = channel.ideal_metric(ns, nb)
    return user, counts, metric


class CodePropertyTest(unittest.TestCase):

    def test_puncturing_not_catastrophic(self):
        for rate_code in range(3):
            for pattern in range(1, 16):
                for period in (1, 2, 3, 4):
                    if pattern >> period:
                        continue
                    error = np.zeros(code.steps_of(rate_code), dtype=np.uint8)
                    span = np.arange(100, 2100)
                    error[span] = (pattern >> (span % period)) & 1
                    weight = int(code.puncture(code.conv_encode(error), rate_code).sum())
                    with self.subTest(rate=code.RATE_NAMES[rate_code], period=period,
                                      pattern=pattern):
                        self.assertGreater(weight, 100)


class NoiselessTest(unittest.TestCase):

    def test_every_mode(self):
        for m_code in range(4):
            for rate_code in range(3):
                with self.subTest(M=code.m_of(m_code), rate=code.RATE_NAMES[rate_code]):
                    user, counts, metric = transmit(m_code, rate_code, 2, None, None,
                                                    10 * m_code + rate_code)
                    res = decoder.decode(counts, metric, m_code, rate_code, iterations=8,
                                         early_stop=True)
                    self.assertTrue(np.all(res["crc_ok"]))
                    self.assertTrue(np.array_equal(res["data"], user))


class ConvergenceTest(unittest.TestCase):

    def check(self, m_code, rate_code, ns, seed):
        user, counts, metric = transmit(m_code, rate_code, 4, ns, 0.05, seed)
        res = decoder.decode(counts, metric, m_code, rate_code, iterations=8, early_stop=True)
        self.assertTrue(np.all(res["crc_ok"]))
        self.assertTrue(np.array_equal(res["data"], user))
        self.assertTrue(np.all(res["early"]))
        self.assertTrue(np.all(res["iterations"] < 8))
        self.assertTrue(np.all(res["inner_phases"] == res["iterations"] + 1))
        self.assertTrue(np.all(res["outer_phases"] == res["iterations"]))

    def test_m16_rate13(self):
        self.check(0, 0, 1.4, 31)

    def test_m64_rate12(self):
        self.check(2, 1, 2.2, 32)


class EarlyStopTest(unittest.TestCase):

    def test_records(self):
        user, counts, metric = transmit(1, 0, 3, 1.5, 0.05, 40)
        full = decoder.decode(counts, metric, 1, 0, iterations=6, early_stop=False, record=True)
        stop = decoder.decode(counts, metric, 1, 0, iterations=6, early_stop=True, record=True)
        self.assertTrue(np.all(full["iterations"] == 6))
        self.assertFalse(np.any(full["early"]))
        self.assertTrue(np.all(full["inner_phases"] == 6))
        for row in range(3):
            passes = [bool(c[row]) for c in full["crc"]]
            first = passes.index(True) + 1 if True in passes and passes.index(True) < 5 else None
            if first is None:
                self.assertEqual(stop["iterations"][row], 6)
                self.assertEqual(bool(stop["crc_ok"][row]), passes[-1])
                continue
            self.assertEqual(stop["iterations"][row], first)
            self.assertEqual(stop["inner_phases"][row], first + 1)
            for i in range(first):
                self.assertTrue(np.array_equal(stop["dec"][i][row], full["dec"][i][row]))
                self.assertTrue(np.array_equal(stop["outer_out"][i][row], full["outer_out"][i][row]))
            block, _ = decoder.crc_pass(full["dec"][first - 1][row:row + 1], 0)
            self.assertTrue(np.array_equal(stop["data"][row], block[0, :code.k_of(0)]))

    def test_iteration_limit(self):
        user, counts, metric = transmit(0, 0, 1, 0.5, 0.05, 41)
        res = decoder.decode(counts, metric, 0, 0, iterations=3, early_stop=True, record=True)
        self.assertEqual(int(res["iterations"][0]), 3)
        self.assertEqual(len(res["dec"]), 3)
        self.assertEqual(bool(res["crc_ok"][0]), bool(res["crc"][2][0]))


class CountWordTest(unittest.TestCase):

    def test_round_trip(self):
        rng = np.random.default_rng(50)
        for m_code in range(4):
            counts = rng.integers(0, 16, size=(code.symbols_per_cw(m_code), code.m_of(m_code)),
                                  dtype=np.uint8)
            words = channel.pack_count_slots(counts, m_code)
            self.assertTrue(np.array_equal(channel.unpack_count_slots(words, m_code), counts))

    def test_m16_layout(self):
        counts = np.zeros((4200, 16), dtype=np.uint8)
        counts[263 + 2, 5] = 7
        counts[263 + 3, 0] = 9
        lines = channel.count_hex_lines(counts, 0)
        self.assertEqual(len(lines), 9600)
        self.assertEqual(lines[600 + 1], "%032x" % ((9 << 64) | (7 << 20)))

    def test_metric_table(self):
        table = channel.ideal_metric(2.0, 0.05)
        self.assertEqual(table[0], 0)
        self.assertEqual(table[1], round(4 * np.log1p(40.0)))
        self.assertTrue(np.all(table <= 63))


if __name__ == "__main__":
    unittest.main()
