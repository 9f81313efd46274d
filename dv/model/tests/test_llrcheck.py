# ==============================================================================
# test_llrcheck.py : LLR memory requests under the window schedule
# ==============================================================================

import unittest

from cpd_model import code
from cpd_model import llrcheck


class LlrRequestTest(unittest.TestCase):

    def test_outer(self):
        for rate_code in range(3):
            with self.subTest(rate=code.RATE_NAMES[rate_code]):
                self.assertEqual(llrcheck.check_phase(*llrcheck.outer_requests(rate_code)), [])

    def test_inner(self):
        for m_code in range(4):
            with self.subTest(M=code.m_of(m_code)):
                self.assertEqual(llrcheck.check_phase(*llrcheck.inner_requests(m_code)), [])

    def test_four_lanes_collide(self):
        # the check must see the rate 1/3 collision of a four-lane memory
        saved = llrcheck.LLR_LANES
        llrcheck.LLR_LANES = 4
        try:
            self.assertNotEqual(llrcheck.check_phase(*llrcheck.outer_requests(0)), [])
        finally:
            llrcheck.LLR_LANES = saved


if __name__ == "__main__":
    unittest.main()
