# ==============================================================================
# test_units.py : offload, law, drive stage, spiral and mode rules
# ==============================================================================

import unittest

from cpd_fpc_model import regs
from cpd_fpc_model.arith import round_shift, sat, signed
from cpd_fpc_model.law import Law, drive_stage
from cpd_fpc_model.mode import SPIRAL, ModeUnit, spiral_points
from cpd_fpc_model.out import dac_word, offload_step, offload_word, record_beats
from cpd_fpc_model.cent import Centroid
from cpd_fpc_model.regs import LoopSet, reset_words

DRIVES = (0, 1, -1, 2, 100, -100, 1000, 12345, -23456, 32767, -32768)


def loop_with(fields=None):
    words = reset_words()
    words.update(fields or {})
    return LoopSet(words)


# -----------------------------------------------------------------------------
# Arithmetic helpers
# -----------------------------------------------------------------------------
class ArithTest(unittest.TestCase):

    def test_saturation(self):
        self.assertEqual([sat(v, 16) for v in (40000, -40000, 32767, -32768)],
                         [32767, -32768, 32767, -32768])
        self.assertEqual(sat(1 << 23, 24), (1 << 23) - 1)

    def test_round_half_up(self):
        self.assertEqual([round_shift(v, 1) for v in (-3, -2, -1, 0, 1, 2, 3)],
                         [-1, -1, 0, 0, 1, 1, 2])
        self.assertEqual(round_shift(-128, 8), 0)
        self.assertEqual(round_shift(-129, 8), -1)

    def test_signed(self):
        self.assertEqual(signed(0x800000, 24), -(1 << 23))
        self.assertEqual(signed(0xFFFF, 16), -1)


# -----------------------------------------------------------------------------
# Offload filter (design review F8)
# -----------------------------------------------------------------------------
class OffloadTest(unittest.TestCase):

    def settle(self, state, drive, k):
        for _ in range(40 << k):
            following = offload_step(state, drive, k)
            if following == state:
                break
            state = following
        return state

    def test_steps_settle_exactly(self):
        for k in range(16):
            pairs = [(start, drive) for start in DRIVES for drive in DRIVES]
            if k > 8:
                pairs = [(0, 100), (100, 0), (0, -1), (-1, 0), (12345, 12445), (-32768, -32668)]
            for start, drive in pairs:
                    state = self.settle(start << 16, drive, k)
                    self.assertEqual(offload_word(state), drive, (k, start, drive))
                    self.assertLessEqual(abs(state - (drive << 16)), 1 << 15)
                    self.assertLess(state, 1 << 31)

    def test_small_steps_up_and_down(self):
        for k in range(16):
            state = 0
            for drive in (1, 2, 3, 100, 99, -1, 0) if k <= 8 else (1, 0, -1):
                state = self.settle(state, drive, k)
                self.assertEqual(offload_word(state), drive, (k, drive))

    def test_review_case(self):
        state = self.settle(0, 100, 8)
        self.assertEqual((offload_word(state), abs(state - (100 << 16)) <= 1 << 7), (100, True))

    def test_first_step(self):
        self.assertEqual(offload_step(0, 100, 0), 100 << 16)
        self.assertEqual(offload_step(0, 100, 1), 50 << 16)
        self.assertEqual(offload_step(0, 1, 16 - 1), 2)
        self.assertEqual(offload_step(0, -1, 15), -2)

    def test_dac_word(self):
        self.assertEqual(dac_word(-1, 0), 0xFFFF)
        self.assertEqual(dac_word(-1, 1), 0x7FFF)
        self.assertEqual(dac_word(0, 1), 0x8000)
        self.assertEqual(dac_word(-32768, 1), 0x0000)


# -----------------------------------------------------------------------------
# Control law
# -----------------------------------------------------------------------------
SECT = 0x1F1F1F1F


def section_words(axis, index, coefs, shift, integ=False, bypass_others=True):
    fields = {}
    sect = 0x08080808 if bypass_others else 0
    sect &= ~(0xFF << (8 * index))
    sect |= (shift | integ << 4) << (8 * index)
    fields[regs.SECT_X + 4 * axis] = sect
    for coef, value in enumerate(coefs):
        fields[regs.COEF_BASE + 0x80 * axis + 0x20 * index + 4 * coef] = value & 0xFFFFFF
    return fields


class LawTest(unittest.TestCase):

    def run_law(self, loop, law, ex, ey, over_hi=(False, False), under_lo=(False, False)):
        words, errors, states = law.run(loop, ex, ey, list(over_hi), list(under_lo))
        law.states = states
        law.v = words
        return words, errors

    def test_reset_set_gives_base(self):
        law = Law()
        law.load([123, -456])
        words, errors = self.run_law(loop_with(), law, 1000, -1000)
        self.assertEqual(words, [123, -456])
        self.assertEqual(errors, (1000, -1000))

    def test_matrix_rounding_and_saturation(self):
        loop = loop_with({regs.MAT00: 1 << 15, regs.MAT01: 0, regs.MAT10: 0xFFFFFF & -(1 << 23),
                            regs.MAT11: 0})
        law = Law()
        # u = e in data units; y3 = u, drive = round(u / 256)
        words, _ = self.run_law(loop, law, 384, 0)
        self.assertEqual(words[0], 2)
        words, _ = self.run_law(loop, law, -384, 0)
        self.assertEqual(words[0], -1)
        words, _ = self.run_law(loop, law, -32768, 0)
        # u_y = sat24(-2^23 * -32768 >> 15) = 2^23 - 1, v = sat16(32768)
        self.assertEqual(words, [-128, 32767])

    def test_setpoint(self):
        loop = loop_with({regs.SETPOINT: (0xFFFF & -1000) | (500 << 16)})
        _, errors = self.run_law(loop, Law(), 32767, -32768)
        self.assertEqual(errors, (33767, -33268))

    def test_section_shift_and_rounding(self):
        # b0 = 3 at shift 2 is 3 / 2^17
        fields = section_words(0, 0, (3, 0, 0, 0, 0), 2)
        fields[regs.MAT00] = 1 << 15
        loop = loop_with(fields)
        law = Law()
        self.run_law(loop, law, 1 << 16, 0)
        self.assertEqual(law.states[0][0], [1 << 16, 0, 2, 0])
        self.run_law(loop, law, -(1 << 16) - 21846, 0)
        self.assertEqual(law.states[0][0][2], -2)

    def test_integrator_hold_and_deadband(self):
        fields = section_words(0, 0, (1 << 22, 0, 0, 0xFFFFFF & -(1 << 22), 0), 7, integ=True)
        fields[regs.MAT00] = 1 << 15
        fields[regs.INT_DB] = 10
        loop = loop_with(fields)
        law = Law()
        self.run_law(loop, law, 100, 0)
        self.run_law(loop, law, 100, 0)
        self.assertEqual(law.states[0][0][2], 200)
        self.run_law(loop, law, 10, 0)
        self.assertEqual(law.states[0][0][:3], [0, 100, 200])
        self.run_law(loop, law, 11, 0)
        self.assertEqual(law.states[0][0][2], 211)
        # anti-windup holds only toward the limit
        self.run_law(loop, law, 50, 0, over_hi=(True, False))
        self.assertEqual(law.states[0][0][2], 211)
        self.run_law(loop, law, -50, 0, over_hi=(True, False))
        self.assertEqual(law.states[0][0][2], 161)
        self.run_law(loop, law, -50, 0, under_lo=(True, False))
        self.assertEqual(law.states[0][0][2], 161)
        # the other axis is untouched
        self.assertEqual(law.states[1][0], [0, 0, 0, 0])

    def test_bypass_clears_states(self):
        fields = section_words(0, 1, (1 << 22, 0, 0, 0, 0), 7)
        fields[regs.MAT00] = 1 << 15
        law = Law()
        self.run_law(loop_with(fields), law, 500, 0)
        self.assertEqual(law.states[0][1], [500, 0, 500, 0])
        self.run_law(loop_with({regs.MAT00: 1 << 15}), law, 500, 0)
        self.assertEqual(law.states[0][1], [0, 0, 0, 0])

    def test_accumulator_extremes(self):
        # every product at its largest, both signs
        top = (1 << 23) - 1
        fields = section_words(0, 0, (top, top, top, 0xFFFFFF & -(1 << 23), 0xFFFFFF & -(1 << 23)), 0)
        fields[regs.MAT00] = top
        law = Law()
        for _ in range(3):
            self.run_law(loop_with(fields), law, 32767, 0)
        self.assertEqual(law.states[0][0][2], top)
        words, _ = self.run_law(loop_with(fields), law, -32768, 0)
        self.assertEqual(words[0], 32767)


class DriveStageTest(unittest.TestCase):

    def test_slew_then_clamp(self):
        self.assertEqual(drive_stage(900, 0, -1000, 1000, 50), (50, False, False))
        self.assertEqual(drive_stage(2000, 990, -1000, 1000, 50), (1000, True, False))
        # narrowed limits move the word at once (design review F1)
        self.assertEqual(drive_stage(900, 900, -500, 500, 50), (500, True, False))
        self.assertEqual(drive_stage(-900, 0, -500, 500, 0xFFFF), (-500, False, True))

    def test_crossed_limits_and_zero_slew(self):
        self.assertEqual(drive_stage(0, 0, 100, -100, 10)[0], -100)
        self.assertEqual(drive_stage(300, 7, -1000, 1000, 0), (7, False, False))
        self.assertEqual(drive_stage(32767, -32768, -32768, 32767, 0xFFFF), (32767, False, False))


# -----------------------------------------------------------------------------
# Mode unit
# -----------------------------------------------------------------------------
class SpiralTest(unittest.TestCase):

    def test_first_points(self):
        self.assertEqual(SPIRAL[:10], [(0, 0), (1, 0), (1, 1), (0, 1), (-1, 1), (-1, 0),
                                       (-1, -1), (0, -1), (1, -1), (2, -1)])

    def test_point_count_covers_square(self):
        for rings in (0, 1, 2, 5, 63):
            points = spiral_points(rings)
            self.assertEqual(len(points), (2 * rings + 1) ** 2)
            self.assertEqual(len(set(points)), len(points))
            self.assertEqual(max(max(abs(x), abs(y)) for x, y in points), rings)


class ModeTest(unittest.TestCase):

    def loop(self, acq_n=2, dwell=3, rings=1, restart=1, los_n=2, hold_max=4, to_scan=1):
        return loop_with({regs.DWELL_ACQ: dwell | acq_n << 16,
                            regs.SCAN_CFG: 100 | rings << 16 | restart << 24 | to_scan << 25,
                            regs.LOS_HOLD: los_n | hold_max << 16})

    def test_scan_dwell_and_end(self):
        unit = ModeUnit()
        loop = self.loop()
        unit.tick(loop, regs.MODE_SCAN, True, False)
        points = []
        fails = []
        for _ in range(28):
            decision = unit.tick(loop, None, True, False)
            points.append(decision.point)
            fails.append(decision.scan_fail)
        self.assertEqual(points[:4], [(0, 0), (0, 0), (1, 0), (1, 0)])
        self.assertEqual(fails.index(True), 26)
        self.assertEqual(points[23:27], [(1, -1), (1, -1), (1, -1), (0, 0)])

    def test_dwell_pauses_during_acquisition(self):
        unit = ModeUnit()
        loop = self.loop(acq_n=3, dwell=1)
        unit.tick(loop, regs.MODE_SCAN, True, False)
        self.assertEqual(unit.tick(loop, None, False, True).point, (0, 0))
        self.assertEqual(unit.tick(loop, None, False, True).point, (0, 0))
        decision = unit.tick(loop, None, False, True)
        self.assertEqual((decision.mode, decision.load, decision.acq), (regs.MODE_TRACK, True, True))

    def test_scan_end_to_idle(self):
        unit = ModeUnit()
        loop = self.loop(rings=0, dwell=0, restart=0)
        unit.tick(loop, regs.MODE_SCAN, True, False)
        decision = unit.tick(loop, None, True, False)
        self.assertEqual((decision.mode, decision.scan_fail), (regs.MODE_IDLE, True))

    def test_loss_and_return(self):
        unit = ModeUnit()
        loop = self.loop(acq_n=0, los_n=0)
        unit.tick(loop, regs.MODE_TRACK, False, True)
        decision = unit.tick(loop, None, True, False)
        self.assertEqual((decision.mode, decision.los, unit.los_hold), (regs.MODE_HOLD, True, True))
        decision = unit.tick(loop, None, False, True)
        self.assertEqual((decision.mode, decision.load, decision.acq), (regs.MODE_TRACK, False, True))

    def test_hold_by_request_loads(self):
        unit = ModeUnit()
        loop = self.loop(acq_n=1)
        decision = unit.tick(loop, regs.MODE_HOLD, False, True)
        self.assertEqual((decision.mode, decision.los), (regs.MODE_HOLD, False))
        decision = unit.tick(loop, None, False, True)
        self.assertEqual((decision.mode, decision.load), (regs.MODE_TRACK, True))

    def test_hold_timeout(self):
        unit = ModeUnit()
        loop = self.loop(hold_max=3, to_scan=0)
        unit.tick(loop, regs.MODE_HOLD, True, False)
        modes = [unit.tick(loop, None, True, False).mode for _ in range(3)]
        self.assertEqual(modes, [regs.MODE_HOLD, regs.MODE_HOLD, regs.MODE_IDLE])
        unit.tick(loop, regs.MODE_HOLD, True, False)
        loop = self.loop(hold_max=0)
        modes = {unit.tick(loop, None, True, False).mode for _ in range(100)}
        self.assertEqual(modes, {regs.MODE_HOLD})


# -----------------------------------------------------------------------------
# Telemetry record
# -----------------------------------------------------------------------------
class RecordTest(unittest.TestCase):

    def test_fields(self):
        beat0, beat1 = record_beats(Centroid(False, True, 999, 0, 0), (-1, 2), regs.MODE_HOLD,
                                    0, (1, 0), 1, 0x12345678)
        self.assertEqual(beat0, 999 | 1 << 30)
        self.assertEqual(beat1, 0xFFFF | 2 << 16 | 4 << 32 | 1 << 36 | 1 << 38 | 0x345678 << 40)
        beat0, _ = record_beats(Centroid(True, True, 0, 0, 0), (0, 0), 0, 0, (0, 0), 0, 0)
        self.assertEqual(beat0, 3 << 30)
        beat0, _ = record_beats(Centroid(False, False, 5, -1, -32768), (0, 0), 0, 1, (0, 0), 0, 0)
        self.assertEqual(beat0, 5 | 0xFFFF << 32 | 0x8000 << 48)


if __name__ == "__main__":
    unittest.main()
