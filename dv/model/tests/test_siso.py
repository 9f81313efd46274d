# ==============================================================================
# test_siso.py : vectorized SISO phases against step-by-step ones
# ==============================================================================

import unittest

import numpy as np

import scalar_siso
from cpd_model import channel
from cpd_model import code
from cpd_model import siso


def noisy_case(m_code, rate_code, seed, ns=1.5, nb=0.2):
    rng = np.random.default_rng(seed)
    user = code.random_user_bits(rng, rate_code)
    values = code.encode_codeword(user, m_code, rate_code)
    counts = channel.slot_counts(values, m_code, ns, nb, rng)
    return counts, channel.ideal_metric(ns, nb)


def random_memory(seed):
    rng = np.random.default_rng(seed)
    return rng.integers(-31, 32, size=code.CW_BITS).astype(np.int32)


class PrimitiveTest(unittest.TestCase):

    def test_maxstar(self):
        for a in range(-12, 13):
            for b in range(-12, 13):
                self.assertEqual(int(siso.maxstar(np.int32(a), np.int32(b))),
                                 scalar_siso.maxstar(a, b))

    def test_tree_order(self):
        values = [0, 9, 3, 3, -20, 40, 7, 6]
        self.assertEqual(int(siso.tree(np.array(values))), scalar_siso.tree(values))
        self.assertEqual(int(siso.accumulate(np.array(values))), scalar_siso.accumulate(values))


class RangeTest(unittest.TestCase):

    def test_inner_metric_ranges(self):
        # largest magnitudes: full metric table and saturated priors of one sign
        for m_code in range(4):
            counts, _ = noisy_case(m_code, 0, 60 + m_code, ns=4.0, nb=1.0)
            metric = np.full((1, 16), 63, dtype=np.int32)
            metric[0, 0] = 0
            for sign in (-31, 31):
                prior = np.full((1, code.CW_BITS), sign, dtype=np.int32)
                gamma = siso.inner_gamma(counts[None], metric, prior, m_code)
                reduced = siso.inner_reduce(gamma)
                self.assertGreaterEqual(int(gamma.min()), -217)
                self.assertLessEqual(int(gamma.max()), 280)
                self.assertGreaterEqual(int(reduced.min()), -217)
                self.assertLessEqual(int(reduced.max()), 310)


class InnerTest(unittest.TestCase):

    def check_inner(self, m_code, seed):
        counts, metric = noisy_case(m_code, 0, seed)
        prior = random_memory(seed + 100)

        # first phase: zero priors, uniform boundaries
        ext, state = siso.inner_phase(counts[None], metric[None], None, m_code)
        ref, ref_state = scalar_siso.inner_phase(counts.tolist(), metric.tolist(), None,
                                                 m_code, None)
        self.assertEqual(ext[0].tolist(), ref)

        # later phase: priors and carried boundaries
        ext, _ = siso.inner_phase(counts[None], metric[None], prior[None], m_code, state)
        ref, _ = scalar_siso.inner_phase(counts.tolist(), metric.tolist(), prior.tolist(),
                                         m_code, ref_state)
        self.assertEqual(ext[0].tolist(), ref)

    def test_inner_m16(self):
        self.check_inner(0, 10)

    def test_inner_m64(self):
        self.check_inner(2, 11)


class OuterTest(unittest.TestCase):

    def check_outer(self, rate_code, seed):
        first = random_memory(seed)
        second = random_memory(seed + 1)
        mem, dec, state = siso.outer_phase(first[None], rate_code)
        ref, ref_dec, ref_state = scalar_siso.outer_phase(first.tolist(), rate_code, None)
        self.assertEqual(mem[0].tolist(), ref)
        self.assertEqual(dec[0].tolist(), ref_dec)
        mem, dec, _ = siso.outer_phase(second[None], rate_code, state)
        ref, ref_dec, _ = scalar_siso.outer_phase(second.tolist(), rate_code, ref_state)
        self.assertEqual(mem[0].tolist(), ref)
        self.assertEqual(dec[0].tolist(), ref_dec)

    def test_outer_rates(self):
        for rate_code in range(3):
            with self.subTest(rate=code.RATE_NAMES[rate_code]):
                self.check_outer(rate_code, 20 + rate_code)


if __name__ == "__main__":
    unittest.main()
