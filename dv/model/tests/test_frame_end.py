# ==============================================================================
# test_frame_end.py : new-start discard and partial codeword claims
# ==============================================================================

import unittest

import numpy as np

from cpd_model import buffers
from cpd_model import code
from cpd_model import rx

M16      = 0
RATE     = 2
PER      = code.symbols_per_cw(M16)
START    = 100
HEADER   = (rx.HEADER_SYMS + rx.PAD_SYMS) * rx.FRAME_SLOTS
FRAME_AT = START + 40


# ------------------------------------------------------------------------------
# Helpers
# ------------------------------------------------------------------------------
class FixedMode:
    """Header gives M=16 with a fixed codeword count, as the controller would."""

    def __init__(self, count):
        self.count = count

    def header_done(self, frame):
        return (M16, RATE, self.count)

    def symbol_done(self, frame, symbol):
        if symbol.field != rx.FIELD_PAYLOAD:
            return False
        return symbol.index - frame.payload_from + 1 >= self.count * PER


class FrameAt:
    """Sync search that reports the end of the marker in one window."""

    def __init__(self, window):
        self.at = window

    def window(self, cycle, current, phi):
        return "frame" if cycle == self.at else None


def crossing(position, phase):
    """First window whose update takes the NCO to position (slots) at nominal rate."""
    return START - 1 + -(-(position * rx.ONE_SLOT - phase) // rx.NOMINAL_RATE)


def header_position(phase, preset):
    """Stream position of header symbol 0, counted from the lead-in symbol."""
    if not preset:
        return rx.LEAD_SLOTS
    position = rx.LEAD_SLOTS
    while crossing(position, phase) < FRAME_AT:
        position += rx.FRAME_SLOTS
    return position


def payload_end(phase, preset, symbol, guard):
    """Window of the last data slot, or of the last guard slot, of a payload symbol."""
    length = code.m_of(M16) * 5 // 4
    position = header_position(phase, preset) + HEADER + length * symbol + code.m_of(M16)
    return crossing(position + (length - code.m_of(M16) if guard else 0), phase)


def run(count, end_cycle, phase, preset, reason=rx.STOP_START):
    events = rx.Events(cycles=np.zeros(0, dtype=np.int64), ticks=np.zeros(0, dtype=np.int64),
                       windows=np.zeros(0, dtype=np.int64))
    runner = rx.FrameRunner(events, rx.LoopSettings(los_syms=0), FixedMode(count))
    sync = FrameAt(FRAME_AT) if preset else None
    return runner.run(START, rx.NOMINAL_RATE, phase, end_cycle, reason, sync=sync)


def payload(frame):
    return [s for s in frame.symbols if s.field == rx.FIELD_PAYLOAD]


# ------------------------------------------------------------------------------
# Discard at a new start
# ------------------------------------------------------------------------------
class DiscardTest(unittest.TestCase):

    # Phases of 0.3, 3.3 and 6.3 slots put the last data slot of payload
    # symbol PER - 1 both in the window of its last guard slot and in the one
    # before it.
    PHASES = [int((k + 0.3) * rx.ONE_SLOT) for k in range(8)]

    def test_phases_split_data_and_guard(self):
        split = [payload_end(p, False, PER - 1, True) - payload_end(p, False, PER - 1, False)
                 for p in self.PHASES[::3]]
        self.assertIn(0, split)
        self.assertIn(1, split)

    def test_slot_windows(self):
        for preset in (False, True):
            frame = run(1, START + 20000, self.PHASES[3], preset, rx.STOP_DATA_END)
            symbols = payload(frame)
            self.assertEqual(frame.stop, rx.STOP_NORMAL)
            self.assertEqual(len(symbols), PER)
            for number in (0, 1, PER - 1):
                self.assertEqual(symbols[number].data_cycle,
                                 payload_end(self.PHASES[3], preset, number, False))
                self.assertEqual(symbols[number].end_cycle,
                                 payload_end(self.PHASES[3], preset, number, True))

    def check_mid(self, preset):
        # codeword 0 of 2, cut by a start in window W
        for phase in self.PHASES[::3]:
            edge = payload_end(phase, preset, PER - 1, True)
            kept = run(2, edge + 5, phase, preset)
            self.assertEqual(kept.stop, rx.STOP_START)
            self.assertEqual(len(payload(kept)), PER)
            self.assertTrue(all(s.end_cycle <= edge for s in payload(kept)))
            cut = run(2, edge + 4, phase, preset)
            self.assertEqual(cut.stop, rx.STOP_START)
            self.assertEqual(len(payload(cut)), PER - 1)

    def check_end(self, preset):
        # last declared codeword, which ends the burst only when it is kept
        for phase in self.PHASES[::3]:
            edge = payload_end(phase, preset, PER - 1, True)
            kept = run(1, edge + 5, phase, preset)
            self.assertEqual(kept.stop, rx.STOP_NORMAL)
            self.assertEqual(len(payload(kept)), PER)
            cut = run(1, edge + 4, phase, preset)
            self.assertEqual(cut.stop, rx.STOP_START)
            self.assertEqual(cut.stop_cycle, edge + 4)
            self.assertEqual(len(payload(cut)), PER - 1)

    def test_forced_start_mid(self):
        self.check_mid(False)

    def test_forced_start_end(self):
        self.check_end(False)

    def test_preset_mid(self):
        self.check_mid(True)

    def test_preset_end(self):
        self.check_end(True)

    def test_other_stops_keep_all(self):
        phase = self.PHASES[0]
        end = payload_end(phase, False, PER - 1, True)
        frame = run(2, end + 1, phase, False, rx.STOP_DATA_END)
        self.assertEqual(frame.stop, rx.STOP_DATA_END)
        self.assertEqual(len(payload(frame)), PER)
        frame = run(2, end + 1, phase, False, rx.STOP_START)
        kept = sum(1 for number in range(PER - 8, PER)
                   if payload_end(phase, False, number, False) <= end - 4)
        self.assertEqual(len(payload(frame)), PER - 8 + kept)


# ------------------------------------------------------------------------------
# Claims of a partial codeword
# ------------------------------------------------------------------------------
def beats(key):
    return 1


def codeword(burst, number, start, mid, end, complete=True, claims=2):
    return buffers.Codeword(burst=burst, number=number, m_code=2, rate_code=1, start=start,
                            mid=mid, end=end, complete=complete, iterations=8,
                            accept=end if complete else -1, claims=claims)


class ClaimTest(unittest.TestCase):

    def flow(self, partial):
        # Two-half M=64 codewords. The partial codeword of burst 0 is aborted at
        # cycle 30,000, and burst 1 needs all four half-buffers after it.
        words = [codeword(0, 0, 1000, 6000, 11000), partial,
                 codeword(1, 0, 60000, 65000, 70000), codeword(1, 1, 70001, 75000, 80000)]
        return words, buffers.simulate(words, [], 128, out_beats=beats)

    def test_no_claim_without_beat(self):
        words, flow = self.flow(codeword(0, 1, 30000, 30000, 30000, False, claims=0))
        self.assertEqual(flow.dropped, [])
        self.assertEqual([cw.halves for cw in words], [[0, 1], [], [2, 3], [0, 1]])

    def test_no_claim_from_abort_on(self):
        words, flow = self.flow(codeword(0, 1, 30000, 30001, 30000, False))
        self.assertEqual(flow.dropped, [])
        self.assertEqual(words[1].halves, [])
        self.assertEqual(words[2].halves, [2, 3])

    def test_claims_before_abort_are_freed(self):
        words, flow = self.flow(codeword(0, 1, 12000, 20000, 30000, False, claims=2))
        self.assertEqual(flow.dropped, [])
        self.assertEqual(words[2].halves, [2, 3])
        self.assertEqual(words[3].halves, [0, 1])

    def test_first_claim_only(self):
        # one claim, then the abort returns the pointer to its half-buffer
        words, flow = self.flow(codeword(0, 1, 12000, 20000, 30000, False, claims=1))
        self.assertEqual(flow.dropped, [])
        self.assertEqual(words[2].halves, [2, 3])

    def test_accepted_order(self):
        words, flow = self.flow(codeword(0, 1, 30000, 30000, 30000, False, claims=0))
        self.assertEqual([key for key in flow.order if key[0] == "cw"],
                         [("cw", 0), ("cw", 2), ("cw", 3)])


if __name__ == "__main__":
    unittest.main()
