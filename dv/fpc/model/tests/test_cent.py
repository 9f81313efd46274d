# ==============================================================================
# test_cent.py : reciprocal, ratio accuracy and centroid corner cases
# ==============================================================================

import unittest
from fractions import Fraction

import numpy as np

from cpd_fpc_model import cent
from cpd_fpc_model.regs import LoopSet, reset_words, SIG_MIN

MANTISSAS   = np.arange(1 << 23, 1 << 24, dtype=np.int64)
RECIP_LIMIT = 1.64e-5
RATIO_LIMIT = 2.0


def reciprocal_array(mantissa):
    seeds = np.array(cent.SEEDS, dtype=np.int64)
    seed = seeds[(mantissa >> 16) & 0x7F]
    correction = ((1 << 36) - mantissa * seed) >> 12
    return (seed * correction + (1 << 14)) >> 15


def ratio_array(value, recip, lead):
    raw = (value * recip + (1 << (lead + 4))) >> (lead + 5)
    return raw, np.clip(raw, -32768, 32767)


RECIPROCALS = reciprocal_array(MANTISSAS)


# -----------------------------------------------------------------------------
# Reciprocal
# -----------------------------------------------------------------------------
class ReciprocalTest(unittest.TestCase):

    def test_seed_table(self):
        for index, seed in enumerate(cent.SEEDS):
            exact = Fraction(1 << 12) / (1 + Fraction(2 * index + 1, 256))
            self.assertEqual(seed, int(exact + Fraction(1, 2)))
        self.assertEqual((cent.SEEDS[0], cent.SEEDS[127]), (4080, 2052))

    def test_every_mantissa_within_limit(self):
        exact = 2.0 ** 43 / MANTISSAS.astype(np.float64)
        relative = np.abs(RECIPROCALS - exact) / exact
        worst = int(np.argmax(relative))
        print(f"\nreciprocal: worst relative error {relative[worst]:.4g} at m = {int(MANTISSAS[worst]):#x}")
        self.assertLessEqual(float(relative[worst]), RECIP_LIMIT)
        self.assertLess(int(RECIPROCALS.max()), 1 << 21)

    def test_scalar_matches_array(self):
        for mantissa in (1 << 23, (1 << 24) - 1, 0xABCDEF, 0x9FFFFF, 0xC00000, 0xFEFFFF):
            self.assertEqual(cent.reciprocal(mantissa), int(RECIPROCALS[mantissa - (1 << 23)]))


# -----------------------------------------------------------------------------
# Ratio
# -----------------------------------------------------------------------------
class RatioTest(unittest.TestCase):

    def check_full_scale(self, lead, truncated):
        """X = +-sigma for every mantissa at one leading-one position."""
        if lead <= 23:
            sigma = MANTISSAS >> (23 - lead)
            keep = (sigma << (23 - lead)) == MANTISSAS
            sigma = sigma[keep]
            recip = RECIPROCALS[keep]
        else:
            sigma = (MANTISSAS << (lead - 23)) + truncated
            recip = RECIPROCALS
        worst = 0.0
        for sign in (1, -1):
            raw, _ = ratio_array(sign * sigma, recip, lead)
            worst = max(worst, float(np.max(np.abs(raw - sign * 32768.0))))
        return worst

    def test_full_scale_every_sigma(self):
        worst = 0.0
        for lead in range(4, 24):
            worst = max(worst, self.check_full_scale(lead, 0))
        for lead in range(24, 30):
            for truncated in (0, (1 << (lead - 23)) - 1):
                worst = max(worst, self.check_full_scale(lead, truncated))
        print(f"\nratio at |e| = 1: worst {worst:.3f} LSB before saturation")
        self.assertLessEqual(worst, RATIO_LIMIT)

    def test_negative_full_scale(self):
        # The formulas give -32,767 for X = -sigma where r lies more than
        # 0.5 LSB low at |e| = 1, which includes every power of two.
        raw, value = ratio_array(-MANTISSAS, RECIPROCALS, 23)
        short = MANTISSAS[value != -32768]
        print(f"\nX = -sigma: {len(short)} of {len(MANTISSAS)} mantissas give -32767, "
              f"first {int(short[0]):#x}")
        self.assertTrue(np.all((value == -32768) | (value == -32767)))
        self.assertEqual(int(short[0]), 1 << 23)

    def test_all_light_in_two_quadrants(self):
        # design review F5: all light in B and C
        for sigma in (16, 17, 1000, 1 << 20, 3 * 2 ** 20 + 1, (1 << 30) - 1, 0x2FFFFFFF, 65535 * 4096 * 2):
            loop = LoopSet(reset_words())
            half = sigma // 2
            result = cent.centroid((0, half, sigma - half, 0), loop)
            self.assertIn(result.ex, (-32768, -32767))
            self.assertEqual(result.ex, -32767 if sigma in (16, 1 << 20) else -32768)
            result = cent.centroid((half, 0, 0, sigma - half), loop)
            self.assertEqual(result.ex, 32767)
            result = cent.centroid((sigma, 0, 0, 0), loop)
            self.assertEqual((result.ex, result.ey), (32767, 32767))
            result = cent.centroid((0, 0, sigma, 0), loop)
            self.assertEqual(result.ex, result.ey)

    def test_small_sums_every_difference(self):
        worst = 0.0
        for sigma in range(16, 1200):
            lead, mantissa = cent.normalize(sigma)
            recip = cent.reciprocal(mantissa)
            values = np.arange(-sigma, sigma + 1, dtype=np.int64)
            raw, _ = ratio_array(values, recip, lead)
            worst = max(worst, float(np.max(np.abs(raw - 32768.0 * values / sigma))))
        self.assertLessEqual(worst, RATIO_LIMIT)

    def test_random_sums(self):
        rng = np.random.default_rng(5)
        for sigma in rng.integers(16, 1 << 30, size=2000):
            sigma = int(sigma)
            lead, mantissa = cent.normalize(sigma)
            recip = cent.reciprocal(mantissa)
            for value in rng.integers(-sigma, sigma + 1, size=8):
                value = int(value)
                exact = Fraction(32768 * value, sigma)
                self.assertLessEqual(abs(cent.ratio(value, recip, lead) - exact), RATIO_LIMIT
                                     if value != sigma else 1)


# -----------------------------------------------------------------------------
# Centroid
# -----------------------------------------------------------------------------
class CentroidTest(unittest.TestCase):

    def loop(self):
        return LoopSet(reset_words())

    def test_dark_offset_above_sum(self):
        words = reset_words()
        for index in range(4):
            words[0x108 + 4 * index] = 5000
        loop = LoopSet(words)
        result = cent.centroid((4000, 6000, 5000, 7000), loop)
        self.assertEqual(result.sigma, 1000 + 2000)
        self.assertFalse(result.dark)
        self.assertEqual((result.ex, result.ey), (10923, -10923))

    def test_signal_minimum(self):
        words = reset_words()
        words[SIG_MIN] = 1000
        loop = LoopSet(words)
        below = cent.centroid((250, 250, 250, 249), loop)
        at = cent.centroid((250, 250, 250, 250), loop)
        self.assertTrue(below.dark)
        self.assertEqual((below.sigma, below.ex, below.ey), (999, 0, 0))
        self.assertFalse(at.dark)
        self.assertEqual((at.ex, at.ey), (0, 0))

    def test_timeout(self):
        result = cent.centroid(None, self.loop())
        self.assertEqual((result.timeout, result.dark, result.sigma, result.ex, result.ey),
                         (True, True, 0, 0, 0))

    def test_quadrant_signs(self):
        result = cent.centroid((300, 100, 100, 100), self.loop())
        self.assertGreater(result.ex, 0)
        self.assertGreater(result.ey, 0)
        result = cent.centroid((100, 100, 100, 300), self.loop())
        self.assertGreater(result.ex, 0)
        self.assertLess(result.ey, 0)


if __name__ == "__main__":
    unittest.main()
