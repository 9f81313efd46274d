# =============================================================================
# rx.py : window check, slot assignment, NCO loop and framing
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import code

# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------
ONE_SLOT       = 1 << 24
TICK_STEP      = 1 << 20
TICK_CENTRE    = 1 << 19
NOMINAL_RATE   = 0x0800_0000
PHASE_MAX      = 0x13FF_FFFF
TICKS_PER_WIN  = 128
WINDOW_MOD     = 8192
COUNT_MAX      = 15
LEAD_SLOTS     = 20
FRAME_SLOTS    = 20
HEADER_SYMS    = code.HEADER_BITS * code.HEADER_REPEAT
PAD_SYMS       = code.PAD_SYMS
LOOP_DELAY     = 4
DISCARD_WINS   = 4
BEAT_SLOTS     = 8
C_LIMIT        = 1 << 20
I_LIMIT        = 1 << 22
I_FRACTION     = 8
AVG_START      = 8191
LOCKED_MAX     = 65535

FIELD_NONE     = 0
FIELD_SYNC     = 2
FIELD_HEADER   = 3
FIELD_PAD      = 4
FIELD_PAYLOAD  = 5
FIELD_LEAD     = 6

STOP_NORMAL    = "normal"
STOP_LOS       = "los"
STOP_START     = "start"
STOP_HEADER    = "header"
STOP_NO_MODE   = "no_mode"
STOP_SRST      = "soft_reset"
STOP_DATA_END  = "data_end"
STOP_SYNC_MISS = "sync_miss"

# -----------------------------------------------------------------------------
# Gain schedule
# -----------------------------------------------------------------------------
STAGE_FORCED   = "forced"
STAGE_PRESET   = "preset"
STAGE_PAYLOAD  = "payload"

#                offset  kp_wide  ki_wide
STAGES = {
    STAGE_FORCED:  (2,      5,       5),
    STAGE_PRESET:  (2,      6,       5),
    STAGE_PAYLOAD: (2,      5,       6),
}


@dataclass
class LoopSettings:
    kp:        int = 9
    ki:        int = 11
    lock_thr:  int = 0x200
    los_level: int = 2
    los_syms:  int = 24


def rate_word(ppm):
    return int(round(NOMINAL_RATE * (1.0 + ppm * 1e-6)))


def clamp(value, low, high):
    return max(low, min(high, value))


def loop_shifts(settings, stage, locked, length_shift):
    """Shifts kp and ki for the next update, from the locked count before it."""
    offset, kp_wide, ki_wide = STAGES[stage]
    k = max(locked.bit_length() - 1, 0) - offset
    kp = min(settings.kp, max(kp_wide, k))
    ki = min(settings.ki + length_shift, max(ki_wide, 2 * k - 7 + length_shift))
    return kp, ki


# -----------------------------------------------------------------------------
# Symbols
# -----------------------------------------------------------------------------
@dataclass
class Symbol:
    index:      int
    field:      int
    length:     int
    data:       int
    counts:     np.ndarray
    tsum:       np.ndarray
    end_cycle:  int = -1
    seq:        int = -1
    beat_cycle: int = -1
    data_cycle: int = -1

    def slots_done(self, position, cycle):
        """Note the windows of the first beat and of the last data slot."""
        done = position >> 24
        if self.beat_cycle < 0 and done >= BEAT_SLOTS:
            self.beat_cycle = cycle
        if self.data_cycle < 0 and done >= self.data:
            self.data_cycle = cycle

    def guard_sum(self):
        return int(self.counts[self.data:].sum())

    def pulse_slot(self):
        return int(np.argmax(self.counts[:self.data]))

    def tied(self):
        data = self.counts[:self.data]
        return np.count_nonzero(data == data[self.pulse_slot()]) > 1

    def pulse_sum(self):
        # a tied pulse count, or a symbol with no event, gives zero
        if self.tied():
            return 0
        return int(self.tsum[self.pulse_slot()])

    def loop_error(self):
        # neighbour counts at two slots each, pulse sum alone at an edge
        if self.tied():
            return 0
        p = self.pulse_slot()
        if p == 0 or p == self.data - 1:
            return int(self.tsum[p]) * (4 if self.field == FIELD_SYNC else 1)
        return int(self.tsum[p]) + 128 * (int(self.counts[p + 1]) - int(self.counts[p - 1]))

    def length_shift(self):
        if self.field != FIELD_PAYLOAD:
            return 0
        return (self.data // 16).bit_length() - 1


@dataclass
class Frame:
    start:         int
    symbols:       list = field(default_factory=list)
    stop:          str = ""
    stop_cycle:    int = -1
    stop_symbol:   int = -1
    payload_from:  int = -1
    mode:          object = None
    loop_trace:    list = field(default_factory=list)
    sync_symbols:  list = field(default_factory=list)
    frame_cycle:   int = -1
    payload_cycle: int = -1
    partial_beat:  int = -1


# -----------------------------------------------------------------------------
# Events
# -----------------------------------------------------------------------------
@dataclass
class Events:
    """Front-end events as presented: cycle, tick within the window, window field."""

    cycles:  np.ndarray
    ticks:   np.ndarray
    windows: np.ndarray

    def accepted(self):
        return self.windows == (self.cycles % WINDOW_MOD)

    def window_errors(self):
        return int(np.count_nonzero(~self.accepted()))


def events_from_stream(stream, bad=None):
    """Events of a photon stream, with an optional mask of corrupted windows."""
    cycles = stream.cycles.astype(np.int64)
    windows = cycles % WINDOW_MOD
    if bad is not None:
        windows = np.where(bad, (windows + 1) % WINDOW_MOD, windows)
    return Events(cycles=cycles, ticks=stream.ticks % TICKS_PER_WIN, windows=windows)


# -----------------------------------------------------------------------------
# One frame
# -----------------------------------------------------------------------------
class FrameRunner:
    """Runs the NCO, slot assignment and loop of one frame from its start.

    The controller decides the payload mode after the header and when the
    burst is over; it is called as controller.header_done(frame, symbols)
    returning a mode_t-like (m_code, rate_code, count) or None, and
    controller.symbol_done(frame, symbol) returning True to stop the frame
    after that symbol.
    """

    def __init__(self, events, settings, controller):
        self.settings = settings
        self.controller = controller
        keep = events.accepted()
        self.cycles = events.cycles[keep]
        self.ticks = events.ticks[keep]

    def _window_events(self, first, last):
        begin = np.searchsorted(self.cycles, first, side="left")
        end = np.searchsorted(self.cycles, last, side="left")
        return begin, end

    def run(self, start, rate, phase, end_cycle, end_reason=STOP_START, ignore=None, sync=None):
        """Run a frame that starts in window start and is cut at end_cycle.

        With sync given, the start is an acquisition preset. Sync symbols
        follow the lead-in until sync.window() returns "frame", which makes
        the next symbol to begin header symbol 0, or "miss", which ends the
        frame.

        A frame cut by a new start keeps only the symbols whose last slot,
        guard slots included, completes at least DISCARD_WINS + 1 windows
        before end_cycle, the window that the start loads. The slots of the
        later windows are still inside cpd_ingest when the start flushes it,
        and a symbol's last beat waits for its guard slots.
        """
        cfg = self.settings
        frame = Frame(start=start)
        cut = end_cycle - DISCARD_WINS if end_reason == STOP_START else None
        flushed = None
        phi = min(phase, PHASE_MAX)
        integral_nco = 0
        integral = 0
        average = AVG_START
        locked_count = 0
        stage = STAGE_FORCED if sync is None else STAGE_PRESET
        header_armed = sync is None
        sync_next = 0
        seq = -1
        dark_run = 0
        los_end = None
        pending = {}
        payload_length = None
        mode = None

        index = -1
        length = LEAD_SLOTS
        current = self._new_symbol(-1, FIELD_LEAD, LEAD_SLOTS, 16)
        following = None

        # Loop corrections are keyed by the symbol sequence, which runs on
        # from the Sync symbols into the header.
        def make_next():
            nonlocal sync_next
            if not header_armed:
                symbol = self._new_symbol(sync_next, FIELD_SYNC, FRAME_SLOTS, 16)
                sync_next += 1
                return symbol
            if current.field in (FIELD_LEAD, FIELD_SYNC):
                return self._next_symbol(0, frame, payload_length)
            return self._next_symbol(index + 1, frame, payload_length)

        begin, end = self._window_events(start, end_cycle)
        pointer = begin
        cycle = start
        while cycle < end_cycle:
            # sync search on the tick-0 position of the window
            if not header_armed:
                action = sync.window(cycle, current, phi)
                if action == "frame":
                    header_armed = True
                    frame.frame_cycle = cycle
                elif action == "miss":
                    frame.stop, frame.stop_cycle = STOP_SYNC_MISS, cycle
                    return frame

            # slot assignment
            while pointer < end and self.cycles[pointer] == cycle:
                if ignore is None or not ignore(cycle):
                    position = phi + int(self.ticks[pointer]) * TICK_STEP + TICK_CENTRE
                    slot = position >> 24
                    timing = 2 * ((position & (ONE_SLOT - 1)) >> 19) - 31
                    target = current
                    if slot >= length:
                        if following is None:
                            following = make_next()
                        target = following
                        slot -= length
                    if target is not None and slot < target.length:
                        target.counts[slot] = min(COUNT_MAX, target.counts[slot] + 1)
                        target.tsum[slot] += timing
                pointer += 1

            # window update, with any loop output due in this symbol
            correction = 0
            if seq in pending:
                correction, integral_nco = pending.pop(seq)
            phi = phi + rate + (integral_nco >> I_FRACTION) - correction
            if current is not None:
                current.slots_done(phi, cycle)
            completed = None
            if phi >= length * ONE_SLOT:
                phi -= length * ONE_SLOT
                completed = current
                completed.end_cycle = cycle
                completed.seq = seq
                if following is None:
                    following = make_next()
                current = following
                following = None
                seq += 1
                if current is not None:
                    current.slots_done(phi, cycle)
                    index = current.index
                    if current.field == FIELD_PAYLOAD and frame.payload_cycle < 0:
                        frame.payload_cycle = cycle + 1
                length = current.length if current is not None else FRAME_SLOTS

            cycle += 1

            if current is None:
                frame.symbols.append(completed)
                frame.stop, frame.stop_cycle = STOP_NO_MODE, cycle
                return frame

            if completed is None or completed.field == FIELD_LEAD:
                continue

            # flushed at the new start
            if cut is not None and completed.end_cycle >= cut:
                if flushed is None:
                    flushed = completed
                continue

            # symbol done
            if completed.field == FIELD_SYNC:
                frame.sync_symbols.append(completed)
            else:
                frame.symbols.append(completed)
            if completed.field in (FIELD_SYNC, FIELD_HEADER, FIELD_PAYLOAD):
                length_shift = completed.length_shift()
                if completed.field == FIELD_HEADER and stage == STAGE_PRESET:
                    locked_count, stage = 0, STAGE_FORCED
                if completed.index == frame.payload_from and length_shift > 0:
                    locked_count, stage = 0, STAGE_PAYLOAD
                kp, ki = loop_shifts(cfg, stage, locked_count, length_shift)

                error = completed.loop_error()
                proportional = clamp((error << 16) >> kp, -C_LIMIT, C_LIMIT)
                integral = clamp(integral - ((error << 14) >> ki), -I_LIMIT, I_LIMIT)
                pending[completed.seq + LOOP_DELAY] = (proportional, integral)

                # lock, and the locked count for the next symbol's shifts
                average = average + abs(completed.pulse_sum()) - (average >> 4)
                locked = average <= cfg.lock_thr
                if locked:
                    locked_count = min(locked_count + 1, LOCKED_MAX)
                frame.loop_trace.append((completed.index, error, kp, ki, proportional, integral,
                                         average, locked, locked_count))

                pulse = completed.pulse_slot()
                if int(completed.counts[pulse]) < cfg.los_level:
                    dark_run += 1
                else:
                    dark_run = 0
                if cfg.los_syms and dark_run >= cfg.los_syms and los_end is None:
                    los_end = completed.seq + LOOP_DELAY

            if completed.field == FIELD_HEADER and completed.index == HEADER_SYMS - 1:
                mode = self.controller.header_done(frame)
                if mode is None:
                    frame.stop, frame.stop_cycle = STOP_HEADER, cycle
                    return frame
                frame.mode = mode
                payload_length = code.m_of(mode[0]) * 5 // 4
                frame.payload_from = HEADER_SYMS + PAD_SYMS
                if current is not None and current.field == FIELD_PAYLOAD:
                    raise AssertionError("payload began before the mode was known")

            if los_end is not None and completed.seq + 1 >= los_end:
                frame.stop, frame.stop_cycle = STOP_LOS, cycle
                frame.stop_symbol = completed.index
                frame.partial_beat = self._partial_beat(current, cycle)
                return frame

            if self.controller.symbol_done(frame, completed):
                frame.stop, frame.stop_cycle = STOP_NORMAL, cycle
                return frame

        frame.stop, frame.stop_cycle = end_reason, end_cycle
        if cut is not None:
            partial = flushed
            if partial is None and current is not None and current.end_cycle < 0:
                partial = current
            frame.partial_beat = self._partial_beat(partial, cut)
        return frame

    @staticmethod
    def _partial_beat(symbol, limit):
        """Window of the first beat of an unfinished payload symbol, if it is out."""
        if symbol is None or symbol.field != FIELD_PAYLOAD:
            return -1
        return symbol.beat_cycle if 0 <= symbol.beat_cycle < limit else -1

    def _next_symbol(self, index, frame, payload_length):
        if index < HEADER_SYMS:
            return self._new_symbol(index, FIELD_HEADER, FRAME_SLOTS, 16)
        if index < HEADER_SYMS + PAD_SYMS:
            return self._new_symbol(index, FIELD_PAD, FRAME_SLOTS, 16)
        if payload_length is None:
            return None
        return self._new_symbol(index, FIELD_PAYLOAD, payload_length, payload_length * 4 // 5)

    @staticmethod
    def _new_symbol(index, field_code, length, data):
        return Symbol(index=index, field=field_code, length=length, data=data,
                      counts=np.zeros(length, dtype=np.int64),
                      tsum=np.zeros(length, dtype=np.int64))
