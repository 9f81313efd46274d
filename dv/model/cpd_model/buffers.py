# =============================================================================
# buffers.py : header decoding, half-buffers, drops and record order
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import code

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
HALF_BUFFERS  = 4
HB_FREE       = 0
HB_FILLING    = 1
HB_FULL       = 2
HB_DECODING   = 3
RECORD_QUEUE  = 16
EVENT_ROOM    = 8

# Decoder timing estimate, used only to order events in time. Scenarios
# keep every outcome well clear of these figures (see margin below).
PIPELINE      = 20
PHASE_SWITCH  = 16
CRC_PASS      = 175


def half_words(max_m):
    return 300 if max_m == 128 else 175


def halves_needed(m_code, max_m):
    """Half-buffers a codeword of order m_code takes in a MAX_M build."""
    firsts, sizes = code.inner_seg(m_code)
    words = int(np.ceil(sizes.max() * code.m_of(m_code) / 32))
    return 1 if words <= half_words(max_m) else 2


# -----------------------------------------------------------------------------
# Header
# -----------------------------------------------------------------------------
@dataclass
class Header:
    outcome:   str
    info:      int
    m_code:    int
    rate_code: int
    count:     int
    ok:        bool


def decode_header(z0, z1, max_m):
    """Header outcome from the slot 0 and slot 8 sums of its 16 bits."""
    bits = code.header_decide(z0, z1)
    outcome, info, _ = code.header_decode(bits)
    m_code, rate_code, count = code.header_fields(info)
    ok = code.header_valid(outcome, info, max_m)
    return Header(outcome, info, m_code, rate_code, count, ok)


# -----------------------------------------------------------------------------
# Decoder timing
# -----------------------------------------------------------------------------
def phase_cycles(m_code, rate_code):
    q = code.cycles_per_step_inner(m_code)
    inner = (code.inner_windows(m_code) + 1) * 32 * q + PIPELINE
    outer = (code.outer_windows(rate_code) + 1) * 32 + PIPELINE
    return inner, outer


def decode_cycles(m_code, rate_code, iterations):
    """(cycles to the free of the count buffers, cycles to the result)."""
    inner, outer = phase_cycles(m_code, rate_code)
    iteration = inner + outer + 2 * PHASE_SWITCH
    release = (iterations - 1) * iteration + inner
    return release, iterations * iteration + CRC_PASS


# -----------------------------------------------------------------------------
# Flow simulation
# -----------------------------------------------------------------------------
@dataclass
class Codeword:
    burst:      int
    number:     int
    m_code:     int
    rate_code:  int
    start:      int
    mid:        int
    end:        int
    complete:   bool
    iterations: int = 8
    claims:     int = 2
    accept:     int = -1
    halves:     list = field(default_factory=list)
    accepted:   bool = False
    dropped:    bool = False
    decode_at:  int = -1
    release_at: int = -1
    result_at:  int = -1
    out_end:    int = -1


@dataclass
class Flow:
    order:   list
    margin:  int
    dropped: list
    began:   dict = field(default_factory=dict)


class _Machine:
    """Coarse timing of buffers, decoder and output, advanced in time order."""

    def __init__(self, codewords, out_rate, holds, out_beats):
        self.codewords = codewords
        self.out_rate = out_rate
        self.holds = sorted(holds)
        self.out_beats = out_beats
        self.hb_owner = [None] * HALF_BUFFERS
        self.hb_release = [0] * HALF_BUFFERS
        self.full = []
        self.decoder_free = 0
        self.dbuf_free = [0, 0]
        self.dbuf_of = {}
        self.queue = []
        self.out_free = 0
        self.order = []
        self.began = {}

    def advance(self, now):
        progressed = True
        while progressed:
            progressed = self._decode(now) or self._output(now)

    def _decode(self, now):
        if not self.full:
            return False
        index = self.full[0]
        cw = self.codewords[index]
        buf = 0 if self.dbuf_free[0] is not None and (
            self.dbuf_free[1] is None or self.dbuf_free[0] <= self.dbuf_free[1]) else 1
        if self.dbuf_free[buf] is None:
            return False
        start = max(cw.end, self.decoder_free, self.dbuf_free[buf])
        if start > now:
            return False
        release, result = decode_cycles(cw.m_code, cw.rate_code, cw.iterations)
        cw.decode_at = start
        cw.release_at = start + release
        cw.result_at = start + result
        for h in cw.halves:
            self.hb_release[h] = cw.release_at
        self.decoder_free = start + result - CRC_PASS
        self.dbuf_free[buf] = None
        self.dbuf_of[index] = buf
        self.full.pop(0)
        return True

    def _output(self, now):
        if not self.queue:
            return False
        key, queued = self.queue[0]
        ready = queued
        if key[0] == "cw":
            cw = self.codewords[key[1]]
            if cw.result_at < 0:
                return False
            ready = cw.result_at
        begin = max(self.out_free, ready)
        if begin > now:
            return False
        end = self._output_end(begin, self.out_beats(key))
        self.began[key] = begin
        self.out_free = end
        if key[0] == "cw":
            self.codewords[key[1]].out_end = end
            self.dbuf_free[self.dbuf_of.pop(key[1])] = end
        self.order.append(key)
        self.queue.pop(0)
        return True

    def _output_end(self, begin, beats):
        cycle = begin
        remaining = beats / max(self.out_rate, 1e-3)
        for low, high in self.holds:
            if high <= cycle:
                continue
            if cycle + remaining <= low:
                break
            if cycle < low:
                remaining -= low - cycle
            cycle = max(cycle, high)
        return int(cycle + remaining)


def simulate(codewords, event_records, max_m, out_rate=1.0, holds=(), out_beats=None):
    """Find drops and the record order from a coarse timing of the flow.

    codewords are Codeword objects in arrival order, with start, mid (first
    beat of segment 8) and end cycles. A partial codeword makes only as many
    claims as its beats allow (claims), and none from the cycle of its abort
    on. event_records is a list of (cycle, key) for header errors and
    truncations. out_rate is the tready probability and holds a list of
    (from, to) cycles with tready low. out_beats(key) gives the beats of a
    record. The margin is the smallest distance in cycles between a
    half-buffer release and a claim that needed it. An outcome closer than a
    few hundred cycles depends on decoder timing that this model does not
    hold.
    """
    machine = _Machine(codewords, out_rate, list(holds), out_beats)
    arrivals = []
    for index, cw in enumerate(codewords):
        # acceptance, the cycle after the last beat, ahead of the estimate
        accept = cw.end if cw.accept < 0 or not cw.complete else cw.accept
        claims = [cw.start, cw.mid][:min(cw.claims, halves_needed(cw.m_code, max_m))]
        for cycle in claims:
            if cw.complete or cycle < accept:
                arrivals.append((cycle, 1, "claim", index))
        arrivals.append((accept, 0, "end" if cw.complete else "abort", index))
    for cycle, key in event_records:
        arrivals.append((cycle, 2, "event", key))
    arrivals.sort(key=lambda item: (item[0], item[1]))

    margin = 1 << 40
    pointer = 0
    dropped_bursts = set()
    for cycle, _, kind, item in arrivals:
        machine.advance(cycle)
        if kind == "event":
            machine.queue.append((item, cycle))
            continue
        cw = codewords[item]
        # A drop takes the claiming codeword and the later ones of its burst,
        # never one whose last beat has arrived.
        if cw.dropped or (kind == "claim" and cw.burst in dropped_bursts):
            cw.dropped = True
            continue
        if kind == "claim":
            other = machine.hb_owner[pointer]
            busy = False
            if other is not None:
                release = codewords[other].release_at
                busy = codewords[other].decode_at < 0 or release > cycle
                if release >= 0:
                    margin = min(margin, abs(release - cycle))
            if busy:
                cw.dropped = True
                dropped_bursts.add(cw.burst)
                machine.queue.append((("drop", cw.burst, cw.number), cycle))
                if cw.halves:
                    pointer = cw.halves[0]
                    for h in cw.halves:
                        machine.hb_owner[h] = None
                    cw.halves = []
                continue
            cw.halves.append(pointer)
            machine.hb_owner[pointer] = item
            pointer = (pointer + 1) % HALF_BUFFERS
        elif kind == "abort":
            if cw.halves:
                pointer = cw.halves[0]
                for h in cw.halves:
                    machine.hb_owner[h] = None
        else:
            cw.accepted = True
            machine.full.append(item)
            machine.queue.append((("cw", item), cycle))
    machine.advance(1 << 50)
    dropped = [cw for cw in codewords if cw.dropped]
    return Flow(order=machine.order, margin=margin, dropped=dropped, began=machine.began)
