# ==============================================================================
# out.py : DAC words, offload filter and telemetry FIFO
# ==============================================================================

import collections

from .arith import unsigned

FIFO_RECORDS = 8


# -----------------------------------------------------------------------------
# Drive and offload words
# -----------------------------------------------------------------------------
def dac_word(drive, offset):
    word = unsigned(drive, 16)
    return word ^ 0x8000 if offset else word


def offload_step(state, drive, k):
    diff = (drive << 16) - state
    if k == 0:
        return state + diff
    return state + ((diff + (1 << (k - 1))) >> k)


def offload_word(state):
    return (state + (1 << 15)) >> 16


# -----------------------------------------------------------------------------
# Telemetry records
# -----------------------------------------------------------------------------
def record_beats(cent, words, mode, ran, flags, took_set, number):
    beat0 = (cent.sigma | cent.dark << 30 | cent.timeout << 31
             | unsigned(cent.ex, 16) << 32 | unsigned(cent.ey, 16) << 48)
    beat1 = (unsigned(words[0], 16) | unsigned(words[1], 16) << 16 | mode << 32 | ran << 35
             | flags[0] << 36 | flags[1] << 37 | took_set << 38 | (number & 0xFFFFFF) << 40)
    return beat0, beat1


class TelemetryFifo:
    """Record FIFO and stream handshakes, stepped only where beats move."""

    def __init__(self, beats):
        self.beats = beats
        self.records = collections.deque()
        self.current = None
        self.now = 0
        self.ready_changes = [(0, 0)]
        self.ready_index = 0

    def set_ready(self, cycle, value):
        self.ready_changes.append((cycle, value))

    def ready_span(self, cycle):
        """Tready in a cycle and the cycle of its next change, or None."""
        changes = self.ready_changes
        index = self.ready_index
        while index + 1 < len(changes) and changes[index + 1][0] <= cycle:
            index += 1
        self.ready_index = index
        following = changes[index + 1][0] if index + 1 < len(changes) else None
        return changes[index][1], following

    def advance(self, to):
        """Run every cycle before to."""
        while self.now < to:
            cycle = self.now
            if self.current is None:
                if not self.records:
                    self.now = to
                    break
                written = self.records[0][0]
                if written >= cycle:
                    self.now = min(to, written + 1)
                    continue
                self.current = 0
            ready, following = self.ready_span(cycle)
            if not ready:
                self.now = to if following is None else min(to, following)
                continue
            record = self.records[0]
            self.beats.append((cycle, record[1 + self.current], self.current))
            if self.current == 0:
                self.current = 1
            else:
                self.records.popleft()
                self.current = None
            self.now = cycle + 1

    def write(self, cycle, beats):
        """Write a record in a cycle. Returns False when it is dropped."""
        self.advance(cycle)
        if len(self.records) >= FIFO_RECORDS:
            return False
        self.records.append((cycle, *beats))
        return True

    def soft_clear(self, cycle):
        """Drop every record not presented by the end of the cycle."""
        self.advance(cycle + 1)
        if self.current is None:
            self.records.clear()
        else:
            while len(self.records) > 1:
                self.records.pop()

    def hard_reset(self, cycle, end):
        self.advance(cycle)
        self.records.clear()
        self.current = None
        self.now = end + 1
