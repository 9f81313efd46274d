# ==============================================================================
# top.py : cycle-accurate controller model driven by a run trace
# ==============================================================================

import heapq

from . import regs
from .arith import sat, unsigned
from .cent import centroid
from .front import OVERRUN, TICK_TIMEOUT, TICK_UPDATE, Front
from .law import Law, drive_stage
from .mode import ModeUnit
from .out import TelemetryFifo, dac_word, offload_step, offload_word, record_beats
from .regs import (MODE_HOLD, MODE_IDLE, MODE_OPEN, MODE_SCAN, MODE_TRACK, EventLog, LoopSet)
from .trace import Outputs

FPC_LATENCY  = 60
FPC_OFF_LAT  = 62
FPC_SETTLED  = 63
STAT_MAX     = (1 << 32) - 1

# Windows of cycles from which a tick's status and counter effects may be
# read, as offsets from the tick. Only the settled cycle t + 63 is fixed for
# them, and the earliest is the engine step that knows the event.
WINDOW_TICK  = (1, FPC_SETTLED)
WINDOW_MODE  = (22, FPC_SETTLED)
WINDOW_LIMIT = (59, FPC_SETTLED)
WINDOW_DROP  = (60, FPC_SETTLED)
WINDOW_OVER  = (1, FPC_SETTLED)

# Stages of a pending set
PENDING_WAITING, PENDING_TAKEN, PENDING_ASSIGNED = range(3)

# Internal events in one cycle run in this order
EV_ENGINE, EV_SRST_END, EV_DRIVE, EV_OFFLOAD = range(4)


class ModelError(Exception):
    pass


class Model:
    """The controller seen at its ports, cycle by cycle where events occur."""

    def __init__(self):
        self.out = Outputs()
        self.fifo = TelemetryFifo(self.out.beats)
        self.queue = []
        self.sequence = 0
        self.generation = 0
        self.status = [EventLog() for _ in regs.STATUS_BITS]
        self.counters = [EventLog() for _ in regs.COUNTERS]
        self.mask_changes = [(0, 0)]
        self.reset_spans = []
        self.end_cycle = None
        self.ticks = 0
        self.reset_state(0, 0)

    # -------------------------------------------------------------------------
    # Resets
    # -------------------------------------------------------------------------
    def reset_state(self, start, cycles):
        end = start + cycles - 1
        self.generation += 1
        self.shadow = regs.reset_words()
        self.pending = None
        self.pending_stage = None
        self.active = LoopSet(self.shadow)
        self.front = Front(self.active, end)
        self.halt_until = end
        self.srst = None
        self.srst_token = 0
        self.soft_until = -1
        self.activation = None
        self.mode = ModeUnit()
        self.law = Law()
        self.last = [0, 0]
        self.over_hi = [False, False]
        self.under_lo = [False, False]
        self.windup_hi = [False, False]
        self.windup_lo = [False, False]
        self.offload = [0, 0]
        self.tick_number = 0
        self.request = None
        self.open = [0, 0]
        self.irq_mask = 0
        self.last_err = 0
        self.last_sigma = 0
        self.last_drive = 0
        self.stat_sums = [0, 0]
        self.stat_count = 0
        self.stat_ms = [0, 0]
        self.stat_seq = 0

    def hard_reset(self, cycle, cycles):
        self.fifo.hard_reset(cycle, cycle + cycles - 1)
        for log in self.status + self.counters:
            log.hard_reset(cycle)
        self.mask_changes.append((cycle, 0))
        self.reset_spans.append((cycle, cycle + cycles - 1))
        self.reset_state(cycle, cycles)

    # -------------------------------------------------------------------------
    # Event queue
    # -------------------------------------------------------------------------
    def schedule(self, cycle, order, action, *args):
        self.sequence += 1
        heapq.heappush(self.queue, (cycle, order, self.sequence, self.generation, action, args))

    def next_internal(self):
        queue = self.queue
        while queue and queue[0][3] != self.generation:
            heapq.heappop(queue)
        return queue[0][0] if queue else None

    def run_internal(self, cycle):
        queue = self.queue
        while queue and queue[0][0] == cycle:
            _, _, _, generation, action, args = heapq.heappop(queue)
            if generation == self.generation:
                action(cycle, *args)

    def timeout_due(self):
        deadline = self.front.deadline()
        if self.srst is not None and self.srst[0] <= deadline <= self.srst[1]:
            return None
        return max(deadline, self.halt_until + 1)

    def run_until(self, cycle):
        """Run every internal event and timeout before a cycle."""
        while True:
            internal = self.next_internal()
            timeout = self.timeout_due()
            candidates = [c for c in (internal, timeout) if c is not None and c < cycle]
            if not candidates:
                return
            now = min(candidates)
            self.run_internal(now)
            self.front_cycle(now, None)

    # -------------------------------------------------------------------------
    # Run trace
    # -------------------------------------------------------------------------
    def run(self, trace):
        queue = self.queue
        for cycle, events in trace:
            # A sample that neither ends an update nor meets a timeout or an
            # internal event is only summed.
            front = self.front
            if (len(events) == 1 and events[0][0] == "S" and front.count + 1 < front.samples
                    and cycle - front.reference < front.tick_to and (not queue or queue[0][0] > cycle)
                    and cycle > self.halt_until and cycle > self.soft_until and self.srst is None):
                sample = events[0][1]
                sums = front.sums
                sums[0] += sample[0]
                sums[1] += sample[1]
                sums[2] += sample[2]
                sums[3] += sample[3]
                front.count += 1
                continue
            if self.end_cycle is not None:
                raise ModelError(f"cycle {cycle} after the end of the run")
            self.run_until(cycle)
            sample = None
            for kind, values in events:
                if kind == "R":
                    self.hard_reset(cycle, values[0])
            for kind, values in events:
                if kind == "T":
                    self.fifo.set_ready(cycle, values[0])
            self.run_internal(cycle)
            for kind, values in events:
                if kind == "S":
                    if sample is not None:
                        raise ModelError(f"two samples in cycle {cycle}")
                    sample = values
            self.front_cycle(cycle, sample)
            for kind, values in events:
                if kind == "W":
                    self.write(cycle, *values)
            for kind, values in events:
                if kind == "E":
                    self.finish(cycle)
        if self.end_cycle is None:
            raise ModelError("run trace has no end record")
        return self.out

    def halted(self, cycle):
        if cycle <= self.halt_until or cycle <= self.soft_until:
            return True
        return self.srst is not None and self.srst[0] <= cycle <= self.srst[1]

    # -------------------------------------------------------------------------
    # Front
    # -------------------------------------------------------------------------
    def front_cycle(self, cycle, sample):
        if self.halted(cycle):
            return
        front = self.front
        boundary = front.cycle(cycle, sample)
        if boundary is None:
            return
        kind, sums, first = boundary
        if kind == OVERRUN:
            self.counters[regs.CN_OVERRUN].event(cycle + WINDOW_OVER[0], cycle + WINDOW_OVER[1])
            self.status[regs.ST_OVERRUN].event(cycle + WINDOW_OVER[0], cycle + WINDOW_OVER[1])
        else:
            take = self.pending_stage == PENDING_TAKEN
            if take:
                self.pending_stage = PENDING_ASSIGNED
            front.tick(cycle)
            self.ticks += 1
            self.schedule(cycle + 1, EV_ENGINE, self.engine, sums, take)
        if self.pending_stage == PENDING_WAITING:
            front.take(LoopSet(self.pending))
            self.pending_stage = PENDING_TAKEN
        # A one-sample update begun in a timeout cycle would complete in that
        # cycle, so its sample is discarded.
        if first is not None:
            front.start_with(first)

    # -------------------------------------------------------------------------
    # Engine
    # -------------------------------------------------------------------------
    def engine(self, cycle, sums, take):
        tick = cycle - 1
        if take:
            self.active = LoopSet(self.pending)
            self.pending = None
            self.pending_stage = None
            self.activation = cycle
            self.status[regs.ST_COMMIT_DONE].event(cycle + 1, cycle + 1)
            self.stat_sums = [0, 0]
            self.stat_count = 0
        loop = self.active
        request, self.request = self.request, None
        number = self.tick_number
        self.tick_number = (number + 1) & 0xFFFFFFFF

        # centroid and mode
        cent = centroid(sums, loop)
        good = not cent.dark and cent.sigma >= loop.acq_thr
        decision = self.mode.tick(loop, request, cent.dark, good)
        if decision.load:
            self.law.load(self.last)
            self.windup_hi = [False, False]
            self.windup_lo = [False, False]
        mode = decision.mode
        ran = mode == MODE_TRACK and not cent.dark

        # targets
        if ran:
            law_words, errors, states = self.law.run(loop, cent.ex, cent.ey, self.windup_hi,
                                                     self.windup_lo)
        if mode == MODE_IDLE:
            targets = loop.park
        elif mode == MODE_OPEN:
            targets = self.open
        elif mode == MODE_SCAN:
            px, py = decision.point
            targets = (sat(loop.scan_center[0] + px * loop.scan_step, 16),
                       sat(loop.scan_center[1] + py * loop.scan_step, 16))
        elif mode == MODE_TRACK:
            targets = law_words if ran else self.law.v
        else:
            targets = self.last

        # drive stage
        words = [0, 0]
        flags = [0, 0]
        for axis in range(2):
            words[axis], self.over_hi[axis], self.under_lo[axis] = drive_stage(
                targets[axis], self.last[axis], loop.lo[axis], loop.hi[axis], loop.slew)
            flags[axis] = int(self.over_hi[axis] or self.under_lo[axis])
        self.last = words

        # law states and statistics
        if ran:
            self.law.states = states
            self.law.v = list(law_words)
            self.windup_hi = list(self.over_hi)
            self.windup_lo = list(self.under_lo)
            self.stat_sums[0] += errors[0] * errors[0]
            self.stat_sums[1] += errors[1] * errors[1]
            self.stat_count += 1
            if self.stat_count >= 1 << loop.stat_w:
                self.stat_ms = [min(total >> loop.stat_w, STAT_MAX) for total in self.stat_sums]
                self.stat_seq = (self.stat_seq + 1) & 0xFFFFFFFF
                self.stat_sums = [0, 0]
                self.stat_count = 0

        # offload
        for axis in range(2):
            self.offload[axis] = offload_step(self.offload[axis], words[axis], loop.off_k)
        off_words = [offload_word(state) for state in self.offload]

        # registers
        self.last_err = unsigned(cent.ex, 16) | unsigned(cent.ey, 16) << 16
        self.last_sigma = cent.sigma
        self.last_drive = unsigned(words[0], 16) | unsigned(words[1], 16) << 16
        self.count_event(regs.CN_TICK, tick, WINDOW_TICK)
        if cent.dark:
            self.count_event(regs.CN_DARK, tick, WINDOW_TICK)
        if cent.timeout:
            self.count_event(regs.CN_TIMEOUT, tick, WINDOW_TICK)
        if any(flags):
            self.count_event(regs.CN_LIMIT, tick, WINDOW_LIMIT, regs.ST_LIMIT)
        if decision.acq:
            self.count_event(regs.CN_ACQ, tick, WINDOW_MODE, regs.ST_ACQ)
        if decision.los:
            self.count_event(regs.CN_LOS, tick, WINDOW_MODE, regs.ST_LOS)
        if decision.scan_fail:
            self.count_event(regs.CN_SCAN_FAIL, tick, WINDOW_MODE, regs.ST_SCAN_FAIL)

        # outputs
        fsm = (dac_word(words[0], loop.dac_offset), dac_word(words[1], loop.dac_offset))
        record = None
        if loop.tlm_en and number % (1 << loop.tlm_dec) == 0:
            record = record_beats(cent, words, mode, int(ran), flags, int(take), number)
        self.schedule(tick + FPC_LATENCY, EV_DRIVE, self.issue, fsm, record)
        if number % (1 << loop.off_dec) == 0:
            self.schedule(tick + FPC_OFF_LAT, EV_OFFLOAD, self.present_offload,
                          unsigned(off_words[0], 16), unsigned(off_words[1], 16))

    def count_event(self, counter, tick, window, status=None):
        self.counters[counter].event(tick + window[0], tick + window[1])
        if status is not None:
            self.status[status].event(tick + window[0], tick + window[1])

    def issue(self, cycle, fsm, record):
        self.out.drives.append((cycle, *fsm))
        if record is not None and not self.fifo.write(cycle, record):
            tick = cycle - FPC_LATENCY
            self.count_event(regs.CN_TLM_DROP, tick, WINDOW_DROP, regs.ST_TLM_DROP)

    def present_offload(self, cycle, x, y):
        self.out.offloads.append((cycle, x, y))

    # -------------------------------------------------------------------------
    # Soft reset
    # -------------------------------------------------------------------------
    def soft_reset_end(self, cycle, token):
        if token != self.srst_token:
            return
        self.fifo.soft_clear(cycle)
        self.front.restart(self.active, cycle)
        if self.pending_stage == PENDING_TAKEN:
            self.pending_stage = PENDING_WAITING
        self.law.clear()
        self.windup_hi = [False, False]
        self.windup_lo = [False, False]
        self.mode.clear()
        self.request = None
        self.stat_sums = [0, 0]
        self.stat_count = 0
        self.srst = None
        self.soft_until = cycle

    # -------------------------------------------------------------------------
    # Register writes
    # -------------------------------------------------------------------------
    def write(self, cycle, address, data, strobe):
        if cycle <= self.halt_until:
            raise ModelError(f"register write in cycle {cycle} during a hard reset")
        address &= 0xFFC
        effect = cycle + 1
        if address in regs.LOOP_WORDS:
            regs.write_loop_word(self.shadow, address, data, strobe)
        elif address == regs.CTRL:
            if strobe & 1:
                self.control(cycle, data)
        elif address == regs.MODE:
            if strobe & 1 and data & 7 <= MODE_HOLD:
                self.request = data & 7
        elif address == regs.STATUS:
            if strobe & 1:
                for bit in range(8):
                    if data >> bit & 1:
                        self.status[bit].clear(effect)
        elif address == regs.IRQ_MASK:
            self.irq_mask = regs.merge(self.irq_mask, data, strobe) & 0xFF
            self.mask_changes.append((effect, self.irq_mask))
        elif address in (regs.OPEN_X, regs.OPEN_Y):
            axis = (address - regs.OPEN_X) // 4
            value = regs.merge(unsigned(self.open[axis], 16), data, strobe) & 0xFFFF
            self.open[axis] = value - 0x10000 if value & 0x8000 else value

    def control(self, cycle, data):
        if data & regs.CTRL_COMMIT:
            if self.pending is not None or self.activation == cycle:
                self.status[regs.ST_COMMIT_REFUSED].event(cycle + 1, cycle + 1)
            else:
                self.pending = dict(self.shadow)
                self.pending_stage = PENDING_WAITING
        if data & regs.CTRL_SRST:
            start = cycle + 1
            end = max(start, self.front.busy_until + 1)
            if self.srst is not None:
                start = self.srst[0]
                end = max(end, self.srst[1])
            self.srst = (start, end)
            self.srst_token += 1
            self.schedule(end, EV_SRST_END, self.soft_reset_end, self.srst_token)
        if data & regs.CTRL_CNT_CLR:
            for log in self.counters:
                log.clear(cycle + 1)

    # -------------------------------------------------------------------------
    # End of run
    # -------------------------------------------------------------------------
    def finish(self, cycle):
        self.end_cycle = cycle
        self.fifo.advance(cycle + 1)
        self.out.drives = [row for row in self.out.drives if row[0] <= cycle]
        self.out.offloads = [row for row in self.out.offloads if row[0] <= cycle]
        self.irq_segments = self.irq_timeline(cycle)
        self.out.irqs = [(start, level) for start, level in self.irq_segments]
        self.out.reads = []
        for address in regs.END_READS:
            value, resp, _, _ = self.read(address)
            self.out.reads.append((address, value, resp))

    def read(self, address):
        """Value, response, compared bits and the largest value of a read.

        The largest value differs from the value for a counter whose count
        is open because a clear met an event of unfixed cycle.
        """
        address &= 0xFFC
        end = self.end_cycle
        if address in regs.LOOP_WORDS:
            value = self.shadow[address]
        elif address == regs.ID:
            value = regs.ID_VALUE
        elif address == regs.VERSION:
            value = regs.VERSION_VALUE
        elif address == regs.CTRL:
            value = int(self.srst is not None) << 1
        elif address == regs.MODE:
            value = (self.mode.mode | int(self.request is not None) << 4
                     | int(self.mode.mode == MODE_HOLD and self.mode.los_hold) << 5)
        elif address == regs.STATUS:
            value = 0
            known = 0xFFFFFFFF
            for bit, log in enumerate(self.status):
                level = self.bit_level(log, end)
                if level is None:
                    known &= ~(1 << bit)
                else:
                    value |= level << bit
            value |= int(self.pending is not None) << regs.ST_COMMIT_PENDING
            value |= int(self.srst is not None) << regs.ST_SRST_BUSY
            return value, regs.OKAY, known, value
        elif address == regs.IRQ_MASK:
            value = self.irq_mask
        elif address in (regs.OPEN_X, regs.OPEN_Y):
            value = unsigned(self.open[(address - regs.OPEN_X) // 4], 16)
        elif address == regs.LAST_ERR:
            value = self.last_err
        elif address == regs.LAST_SIGMA:
            value = self.last_sigma
        elif address == regs.LAST_DRIVE:
            value = self.last_drive
        elif address in regs.COUNTER_ADDRESSES:
            low, high = self.counters[(address - regs.CNT_BASE) // 4].count_range()
            return low, regs.OKAY, 0xFFFFFFFF, high
        elif address == regs.STAT_MSX:
            value = self.stat_ms[0]
        elif address == regs.STAT_MSY:
            value = self.stat_ms[1]
        elif address == regs.STAT_SEQ:
            value = self.stat_seq
        else:
            return 0, regs.SLVERR, 0xFFFFFFFF, 0
        return value, regs.OKAY, 0xFFFFFFFF, value

    # -------------------------------------------------------------------------
    # Interrupt
    # -------------------------------------------------------------------------
    @staticmethod
    def bit_level(log, cycle):
        level = (True, False)
        for start, can_zero, can_one in log.level_segments():
            if start > cycle:
                break
            level = (can_zero, can_one)
        if level[0] and level[1]:
            return None
        return int(level[1])

    def irq_timeline(self, end):
        """Level of o_irq as [(first cycle, 0, 1 or None)], at its changes.

        o_irq in cycle c follows the status and mask of cycle c - 1, and is
        low in every cycle of a hard reset.
        """
        points = {}
        for bit, log in enumerate(self.status):
            for start, can_zero, can_one in log.level_segments():
                points.setdefault(start + 1, []).append((bit, can_zero, can_one))
        for start, mask in self.mask_changes:
            points.setdefault(start + 1, []).append(("mask", mask, None))
        for start, stop in self.reset_spans:
            points.setdefault(start, []).append(("reset", True, None))
            points.setdefault(stop + 1, []).append(("reset", False, None))

        can_zero = [True] * 8
        can_one = [False] * 8
        mask = 0
        in_reset = 0
        segments = []
        for cycle in sorted(points):
            if cycle > end:
                break
            for key, first, second in points[cycle]:
                if key == "mask":
                    mask = first
                elif key == "reset":
                    in_reset += 1 if first else -1
                else:
                    can_zero[key] = first
                    can_one[key] = second
            if in_reset:
                level = 0
            else:
                enabled = [bit for bit in range(8) if mask >> bit & 1]
                high = any(can_one[bit] for bit in enabled)
                low = all(can_zero[bit] for bit in enabled)
                level = None if high and low else int(high)
            if not segments or segments[-1][1] != level:
                segments.append((cycle, level))
        if segments and segments[0] == (0, 0):
            segments = segments[1:]
        return segments
