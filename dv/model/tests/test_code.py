# ==============================================================================
# test_code.py : encoder chain, header code and segment checks
# ==============================================================================

import unittest

import numpy as np

from cpd_model import code


class CrcTest(unittest.TestCase):

    def test_check_value(self):
        self.assertEqual(code.crc32_bits(code.bytes_to_bits(b"123456789")), 0x0376E6E7)

    def test_zero_residue(self):
        rng = np.random.default_rng(1)
        for rate_code in range(3):
            block = code.crc_append(code.random_user_bits(rng, rate_code))
            self.assertEqual(code.crc32_bits(block), 0)
            self.assertEqual(int(code.crc32_bits_batch(block[None])[0]), 0)

    def test_batch_matches_serial(self):
        rng = np.random.default_rng(2)
        bits = rng.integers(0, 2, size=(4, 300), dtype=np.uint8)
        serial = [code.crc32_bits(row) for row in bits]
        self.assertEqual(code.crc32_bits_batch(bits).tolist(), serial)


class ScramblerTest(unittest.TestCase):

    def test_period(self):
        seq = code.prbs15(2 * 32767)
        self.assertTrue(np.array_equal(seq[:32767], seq[32767:]))
        self.assertEqual(int(seq[:32767].sum()), 16384)

    def test_first_bits(self):
        # Q = 0x7FFF gives Q[14] ^ Q[13] = 0 until the first zero reaches bit 13
        self.assertEqual(code.prbs15(16).tolist()[:14], [0] * 14)


class HeaderTest(unittest.TestCase):

    def test_every_single_error_corrected(self):
        for info in range(2048):
            word = code.header_encode(info)
            self.assertEqual(int(np.bitwise_xor.reduce(word)), 0)
            outcome, decoded, _ = code.header_decode(word)
            self.assertEqual((outcome, decoded), (code.HDR_OK, info))
            for pos in range(16):
                bad = word.copy()
                bad[pos] ^= 1
                outcome, decoded, _ = code.header_decode(bad)
                self.assertEqual((outcome, decoded), (code.HDR_CORRECTED, info))

    def test_every_double_error_detected(self):
        for info in (0, 1, 0x2A5, 0x5DA, 2047):
            word = code.header_encode(info)
            for first in range(16):
                for second in range(first + 1, 16):
                    bad = word.copy()
                    bad[first] ^= 1
                    bad[second] ^= 1
                    self.assertEqual(code.header_decode(bad)[0], code.HDR_UNCORR)

    def test_validity(self):
        for m_code in range(4):
            for rate_code in range(4):
                info = code.header_info(m_code, rate_code, 5)
                self.assertEqual(code.header_fields(info), (m_code, rate_code, 5))
                for max_m in (64, 128):
                    expect = rate_code != 3 and code.m_of(m_code) <= max_m
                    self.assertEqual(code.header_valid(code.HDR_OK, info, max_m), expect)
                    self.assertFalse(code.header_valid(code.HDR_UNCORR, info, max_m))


class EncoderTest(unittest.TestCase):

    def test_interleaver_is_permutation(self):
        self.assertEqual(len(np.unique(code.pi_table())), code.CW_BITS)

    def test_sizes(self):
        rng = np.random.default_rng(3)
        for rate_code in range(3):
            user = code.random_user_bits(rng, rate_code)
            for m_code in range(4):
                values, inter = code.encode_codeword(user, m_code, rate_code, intermediates=True)
                self.assertEqual(len(values), code.symbols_per_cw(m_code))
                self.assertTrue(np.all(values < code.m_of(m_code)))
                self.assertEqual(len(inter["w"]), code.steps_of(rate_code))
                self.assertEqual(inter["w"][-2:].tolist(), [0, 0])
                self.assertTrue(np.array_equal(code.symbol_bits(values, m_code), inter["a"]))
                self.assertTrue(np.array_equal(code.deinterleave(inter["d"]), inter["c"]))

    def test_burst_layout(self):
        rng = np.random.default_rng(4)
        values = code.encode_codeword(code.random_user_bits(rng, 1), 2, 1)
        pulses, lengths = code.burst_symbols(2, 1, [values, values])
        frame = 512 + 32 + 128 + 8
        self.assertEqual(len(pulses), frame + 2 * 2800)
        self.assertTrue(np.all(pulses[:512] == 0))
        self.assertEqual(pulses[512:544].tolist(), list(code.SYNC_TABLE))
        self.assertTrue(np.all(pulses[672:680] == code.NO_PULSE))
        self.assertTrue(np.all(lengths[:frame] == 20) and np.all(lengths[frame:] == 80))
        header = pulses[544:672].reshape(16, 8)
        self.assertTrue(np.all(header == header[:, :1]))
        info = code.header_decode((header[:, 0] == 8).astype(np.uint8))[1]
        self.assertEqual(code.header_fields(info), (2, 1, 2))


class SegmentTest(unittest.TestCase):

    def test_outer_segments(self):
        for rate_code in range(3):
            steps = code.outer_seg_steps(rate_code)
            step_idx, _ = code.puncture_map(rate_code)
            engine = step_idx // steps
            self.assertTrue(np.array_equal(np.bincount(engine), np.full(16, 1050)))
            self.assertTrue(np.array_equal(engine, np.arange(code.CW_BITS) // 1050))
            masks = {tuple(tuple(code.kept_mask(rate_code, e * steps + t)) for t in range(4))
                     for e in range(16)}
            self.assertEqual(len(masks), 1)

    def test_inner_segments(self):
        firsts, sizes = code.inner_seg(0)
        for e in range(16):
            start_bit = 4 * firsts[e]
            self.assertEqual(start_bit, 1050 * e + (2 if e % 2 else 0))
            self.assertEqual(sizes[e], 263 if e % 2 == 0 else 262)
            if e % 2 == 0:
                self.assertEqual(4 * (firsts[e] + sizes[e]), 1050 * (e + 1) + 2)
        self.assertEqual(int(sizes.sum()), 4200)
        for m_code, per in ((1, 210), (2, 175), (3, 150)):
            firsts, sizes = code.inner_seg(m_code)
            self.assertTrue(np.all(sizes == per))
            self.assertTrue(np.array_equal(firsts * code.bits_per_symbol(m_code),
                                           1050 * np.arange(16)))

    def test_windows(self):
        self.assertEqual([code.outer_windows(r) for r in range(3)], [11, 17, 22])
        self.assertEqual([code.inner_windows(m) for m in range(4)], [9, 7, 6, 5])


if __name__ == "__main__":
    unittest.main()
