# =============================================================================
# top.py : scenario expansion and the expected record stream
# =============================================================================

import argparse
import json
import os
import sys
from dataclasses import dataclass, field

import numpy as np

from . import buffers
from . import chest
from . import code
from . import decoder
from . import photon
from . import records
from . import regs
from . import rx

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
REG_ID        = 0x000
REG_VERSION   = 0x004
REG_CTRL      = 0x008
REG_ERROR     = 0x00C
REG_FT_RATE   = 0x010
REG_FT_PHASE  = 0x014
REG_FT_START  = 0x018
REG_FT_ARM    = 0x01C
REG_FM_MODE   = 0x020
REG_LOOP_GAIN = 0x030
REG_LOCK_THR  = 0x034
REG_LOS       = 0x038
REG_STATUS    = 0x080
REG_TIMEBASE  = 0x084
REG_BURST_NUM = 0x088
REG_CNT_BASE  = 0x100
ID_VALUE      = 0x43504430

CTRL_ENABLE   = 1 << 0
CTRL_SRST     = 1 << 1
CTRL_FT_EN    = 1 << 2
CTRL_FM_EN    = 1 << 3
CTRL_ES_EN    = 1 << 4

COUNTERS = ("EVENTS", "WIN_ERRORS", "BURSTS", "SYNCS", "SYNC_MISSES", "HDR_CORRECTED",
            "HDR_FAILED", "CW_ACCEPTED", "CW_DECODED", "CRC_PASSED", "CRC_FAILED",
            "ITERATIONS", "CW_DROPPED", "BURSTS_DROPPED", "TRUNCATED", "REC_OVERFLOW",
            "CW_DISCARDED", "DEC_BUSY")


def counter(name):
    return REG_CNT_BASE + 4 * COUNTERS.index(name)


BUILDS = {"default": (1, 128), "max_m_64": (1, 64), "no_acq": (0, 128)}

HEADER_SLOT    = (code.PREAMBLE_SYMS + code.SYNC_SYMS) * code.FRAME_SLOTS
STEADY_LATENCY = 10500
MODE_CHANGE_LATENCY = (16000, 14300, 12500)
ESTIMATE_DELAY = 11
SRST_CYCLES    = 16
FRAME_CYCLES   = (rx.HEADER_SYMS + rx.PAD_SYMS) * rx.FRAME_SLOTS // 8 + 3


# -----------------------------------------------------------------------------
# Case
# -----------------------------------------------------------------------------
@dataclass
class BurstSpec:
    m_code:      int
    rate_code:   int
    codewords:   int
    sent:        float = -1.0
    gap_slots:   int = 0
    data:        str = "random"
    header_flip: list = field(default_factory=list)
    forced_mode: list = None
    epoch:       int = 0
    rate_word:   int = None
    arm_lead:    int = 0
    marker_slot: int = None
    symbols:     int = None
    ns:          float = None
    ppm:         float = None

    def framed(self):
        """The burst carries its marker and header intact, so it can be followed."""
        whole = code.PREAMBLE_SYMS + code.SYNC_SYMS + rx.HEADER_SYMS
        return self.marker_slot is None and (self.symbols is None or self.symbols >= whole)


class Scenario:
    def __init__(self, case, out_dir):
        self.case = case
        self.out_dir = out_dir
        self.name = case["name"]
        self.seed = case.get("seed", self.name)
        self.build = case.get("build", "default")
        self.en_acq, self.max_m = BUILDS[self.build]
        link = case.get("link", {})
        self.link = photon.Link(**link)
        self.slot_phase = case.get("slot_phase", 0.25)
        self.lead_cycles = case.get("lead_cycles", 400)
        self.tail_slots = case.get("tail_slots", 2048)
        self.early_stop = bool(case.get("early_stop", False))
        # CTRL.ITER_MAX stores 1 for a write of 0 and 8 for 9 to 15
        self.iter_field = case.get("iter_max", 8)
        self.iter_max = min(max(self.iter_field, 1), 8)
        self.ready = case.get("ready_permille", 1000)
        self.holds = case.get("holds", [])
        self.loop = rx.LoopSettings(**case.get("loop", {}))
        self.forced_mode = case.get("forced_mode")
        self.forced_timing = case.get("forced_timing", True)
        self.rate_error_ppm = case.get("rate_error_ppm", 0.0)
        self.bursts = [BurstSpec(**spec) for spec in case["bursts"]]
        self.actions = case.get("actions", [])
        self.bad_window_fraction = case.get("bad_window_fraction", 0.0)
        self.dense = case.get("dense_cycles", [])
        self.log = []
        self.discarded = {}
        self.drop_margin = 1 << 40
        self.srst_margin = 1 << 40

    def rng(self, *parts):
        return photon.named_rng("/".join([self.seed] + [str(p) for p in parts]))

    # -------------------------------------------------------------------------
    # Transmitted bursts
    # -------------------------------------------------------------------------
    def make_bursts(self, specs):
        sent = []
        for number, spec in enumerate(specs):
            values = []
            users = []
            count = spec.codewords
            full = count if spec.sent < 0 else int(np.floor(spec.sent))
            for index in range(int(np.ceil(spec.sent)) if spec.sent >= 0 else count):
                if spec.data == "zero":
                    user = np.zeros(code.k_of(spec.rate_code), dtype=np.uint8)
                else:
                    user = code.random_user_bits(self.rng("data", spec.epoch, number, index),
                                                 spec.rate_code)
                users.append(user)
                values.append(code.encode_codeword(user, spec.m_code, spec.rate_code))
            header = code.header_encode(code.header_info(spec.m_code, spec.rate_code, count))
            for position in spec.header_flip:
                header[position] ^= 1
            pulses, lengths = code.burst_symbols(spec.m_code, spec.rate_code, values,
                                                 header_word=header)

            # damaged or missing sync marker, and a burst cut in its frame fields
            if spec.marker_slot is not None:
                marker = slice(code.PREAMBLE_SYMS, code.PREAMBLE_SYMS + code.SYNC_SYMS)
                pulses[marker] = spec.marker_slot
            if spec.sent >= 0 and spec.sent != full:
                per = code.symbols_per_cw(spec.m_code)
                keep = len(pulses) - len(values[-1]) + int((spec.sent - full) * per)
                pulses, lengths = pulses[:keep], lengths[:keep]
            if spec.symbols is not None:
                pulses, lengths = pulses[:spec.symbols], lengths[:spec.symbols]
            burst = photon.Burst(sym_slots=lengths, pulse=pulses, gap_before=spec.gap_slots,
                                 ns=spec.ns, ppm=spec.ppm)
            sent.append((spec, burst, users))
        return sent

    # -------------------------------------------------------------------------
    # Forced timing words
    # -------------------------------------------------------------------------
    def forced_words(self, stream, first_slot, rate_word=None):
        """(S, R, P) that start the NCO so that header symbol 0 begins on time."""
        header_tick = stream.slot_starts[first_slot + HEADER_SLOT]
        seconds = header_tick / photon.TICKS_PER_CYCLE / photon.CLOCK_HZ
        ppm = self.link.ppm + self.link.drift_ppm_s * seconds + self.rate_error_ppm
        rate = rx.rate_word(ppm) if rate_word is None else rate_word
        start = int(np.floor(header_tick / photon.TICKS_PER_CYCLE)) - 1
        offset = header_tick - start * photon.TICKS_PER_CYCLE
        windows = int(offset // photon.TICKS_PER_CYCLE)
        tick = offset - windows * photon.TICKS_PER_CYCLE
        phase = 20 * rx.ONE_SLOT - windows * rate - int(round(tick * rx.TICK_STEP))
        assert 0 <= phase <= rx.PHASE_MAX, "header start too far from the start window"
        return start, rate, phase

    # -------------------------------------------------------------------------
    # Expansion
    # -------------------------------------------------------------------------
    def run(self):
        os.makedirs(self.out_dir, exist_ok=True)
        epochs = sorted({spec.epoch for spec in self.bursts})
        streams = []
        sections = []
        commands = ["# reset and set-up", "rst 16"]
        truth = {}
        for epoch in epochs:
            specs = [s for s in self.bursts if s.epoch == epoch]
            stream, frames, expected, epoch_cmds, epoch_truth = self.run_epoch(epoch, specs)
            streams.append(stream)
            cuttable = any(a.get("op") == "hard_reset" and a.get("epoch", 0) == epoch
                           for a in self.actions)
            sections.append((epoch, cuttable, expected))
            commands += epoch_cmds
            truth.update({f"e{epoch}_{k}": v for k, v in epoch_truth.items()})
        commands.append("end")

        rng = self.rng("lanes")
        photon.write_events(os.path.join(self.out_dir, "events.txt"), streams, rng)
        records.write_expected(os.path.join(self.out_dir, "expect.txt"), sections)
        with open(os.path.join(self.out_dir, "cmd.txt"), "w") as out:
            out.write("\n".join(commands) + "\n")
        np.savez_compressed(os.path.join(self.out_dir, "truth.npz"), **truth)
        total = sum(s.total_cycles for s in streams) + self.case.get("extra_cycles", 60000)
        plusargs = [f"+cmd={self.out_dir}/cmd.txt", f"+events={self.out_dir}/events.txt",
                    f"+expect={self.out_dir}/expect.txt", f"+seed={self.case.get('tb_seed', 1)}",
                    f"+max_cycles={self.case.get('max_cycles', total)}"]
        if self.case.get("latency_limit"):
            plusargs.append(f"+latency_limit={self.case['latency_limit']}")
        if "init_seed" in self.case:
            plusargs += ["+verilator+rand+reset+2", f"+verilator+seed+{self.case['init_seed']}"]
        with open(os.path.join(self.out_dir, "plusargs.txt"), "w") as out:
            out.write(" ".join(plusargs) + "\n")
        with open(os.path.join(self.out_dir, "build.txt"), "w") as out:
            out.write(self.build + "\n")
        with open(os.path.join(self.out_dir, "model.log"), "w") as out:
            out.write("\n".join(self.log) + "\n")
        for line in self.log:
            print(line)

    def run_epoch(self, epoch, specs):
        if not self.forced_timing:
            from . import acq
            return acq.run_live_epoch(self, epoch, specs)
        sent = self.make_bursts(specs)
        rng = self.rng("photons", epoch)
        first_tick = self.lead_cycles * photon.TICKS_PER_CYCLE + self.slot_phase * 16
        stream = photon.generate([b for _, b, _ in sent], self.link, rng, first_tick,
                                 tail_slots=self.tail_slots)
        stream = photon.scatter_lanes(stream, self.rng("scatter", epoch))
        quiet = self.case.get("quiet_cycles", 0) if epoch == 0 else 0
        if quiet:
            keep = stream.cycles >= quiet
            stream.cycles, stream.ticks, stream.lanes = \
                stream.cycles[keep], stream.ticks[keep], stream.lanes[keep]
        starts = [self.forced_words(stream, first, spec.rate_word)
                  for first, spec in zip(stream.burst_first, specs)]
        for item in self.dense:
            if item.get("epoch", 0) == epoch and "from_cw" in item:
                item["from"] = self.cw_end_cycle(specs, starts, item["from_cw"])
                item["to"] = item["from"] + item["length"]
        stream = self.add_dense(stream, epoch)
        bad = None
        if self.bad_window_fraction > 0:
            bad = self.rng("bad", epoch).random(stream.cycles.size) < self.bad_window_fraction
        events = rx.events_from_stream(stream, bad)
        if bad is not None:
            stream.windows = events.windows
            self.log.append(f"epoch {epoch}: {int(bad.sum())} events with a wrong window")
        self.log.append(f"epoch {epoch}: {stream.cycles.size} events, {stream.lost} lost at the"
                        f" front end, {stream.total_cycles} cycles")

        # action times given relative to the end of a codeword
        for action in self.actions:
            if action.get("epoch", 0) == epoch and "after_cw" in action:
                action["cycle"] = self.cw_end_cycle(specs, starts, action["after_cw"])

        # output holds, given in cycles or relative to a burst start
        self.epoch_holds = []
        for hold in self.holds:
            if hold.get("epoch", 0) != epoch:
                continue
            low = hold.get("from", 0)
            high = hold["to"] if "to" in hold else starts[hold["to_burst"]][0] + hold["offset"]
            self.epoch_holds.append((low, high))

        # receive model, with the frames cut by the next start or a soft reset
        resets = self.soft_resets(epoch)
        controller = Controller(self, specs)
        runner = rx.FrameRunner(events, self.loop, controller)
        frames = []
        for index, (start, rate, phase) in enumerate(starts):
            limit = starts[index + 1][0] if index + 1 < len(starts) else stream.total_cycles
            reason = rx.STOP_START if index + 1 < len(starts) else rx.STOP_DATA_END
            for reset in resets:
                if start < reset["cycle"] < limit:
                    limit, reason = reset["cycle"], rx.STOP_SRST
                    break
            controller.begin(index)
            frame = runner.run(start, rate, phase, limit, reason)
            frames.append(frame)
            self.log.append(f"burst {index}: stop {frame.stop} at cycle {frame.stop_cycle},"
                            f" {len(frame.symbols)} symbols")

        # codewords, estimates and the flow
        expected, truth, stats = self.assemble(epoch, specs, sent, stream, frames, controller)
        stats["events"] = int(stream.cycles.size)
        stats["win_errors"] = int(bad.sum()) if bad is not None else 0
        # CNT_BURSTS counts every start followed into the header, also one
        # that a soft reset or loss of signal cuts before its header is decoded
        stats["bursts"] = len(frames)
        stats.update(records=expected, headers=controller.headers, specs=specs,
                     event_cycles=stream.cycles, bad_windows=bad)
        commands = self.epoch_commands(epoch, specs, starts, stats)
        return stream, frames, expected, commands, truth

    @staticmethod
    def cw_end_cycle(specs, starts, where):
        """Approximate cycle of a codeword's last slot, plus an offset."""
        burst, index, offset = where
        spec = specs[burst]
        per = code.symbols_per_cw(spec.m_code) * code.m_of(spec.m_code) * 5 // 32
        return starts[burst][0] + FRAME_CYCLES + (index + 1) * per + offset

    def counter_clear(self, epoch):
        for action in self.actions:
            if action.get("op") == "counter_clear" and action.get("epoch", 0) == epoch:
                return action["cycle"]
        return None

    def soft_reset(self, epoch):
        resets = self.soft_resets(epoch)
        return resets[0] if resets else None

    def soft_resets(self, epoch):
        """Soft resets of an epoch in time order."""
        return sorted((a for a in self.actions
                       if a.get("op") == "soft_reset" and a.get("epoch", 0) == epoch),
                      key=lambda a: a["cycle"])

    def add_dense(self, stream, epoch):
        """Add one event in every cycle of the given ranges."""
        ranges = [d for d in self.dense if d.get("epoch", 0) == epoch]
        if not ranges:
            return stream
        rng = self.rng("dense", epoch)
        cycles = [stream.cycles]
        ticks = [stream.ticks]
        for item in ranges:
            span = np.arange(item["from"], item["to"])
            cycles.append(span)
            if "tick" in item:
                ticks.append(span * photon.TICKS_PER_CYCLE + item["tick"])
            else:
                ticks.append(span * photon.TICKS_PER_CYCLE + rng.integers(0, 128, span.size))
        cycles = np.concatenate(cycles)
        ticks = np.concatenate(ticks)
        order = np.lexsort((ticks, cycles))
        cycles, ticks = cycles[order], ticks[order]
        rank = np.arange(ticks.size) - np.searchsorted(cycles, cycles, side="left")
        keep = rank < photon.FE_LANES
        stream.lost += int(np.count_nonzero(~keep))
        stream.cycles, stream.ticks, stream.lanes = cycles[keep], ticks[keep], rank[keep]
        return photon.scatter_lanes(stream, self.rng("dense-scatter", epoch))

    # -------------------------------------------------------------------------
    # Host commands
    # -------------------------------------------------------------------------
    def ctrl_value(self, fm_en):
        value = CTRL_ENABLE | CTRL_FT_EN | (self.iter_field << 8)
        if fm_en:
            value |= CTRL_FM_EN
        if self.early_stop:
            value |= CTRL_ES_EN
        return value

    def epoch_commands(self, epoch, specs, starts, stats):
        cmds = []
        if epoch > 0:
            cmds += ["# hard reset", f"rst {self.case.get('reset_cycles', 8)}"]
        first_arm = 60
        if self.case.get("register_test") and epoch == 0:
            test, first_arm = regs.register_commands(self)
            cmds += test
        elif self.case.get("first_cycle_access"):
            cmds += regs.first_cycle_commands()
        cmds += [f"rd {REG_ID:03x} {ID_VALUE:08x} ffffffff 0",
                 f"rd {REG_VERSION:03x} {self.version():08x} ffffffff 0"]
        loop = self.loop
        cmds += [f"wr {REG_LOOP_GAIN:03x} {loop.kp | (loop.ki << 8):08x} 0",
                 f"wr {REG_LOCK_THR:03x} {loop.lock_thr:08x} 0",
                 f"wr {REG_LOS:03x} {loop.los_syms | (loop.los_level << 8):08x} 0"]
        actions = [a for a in self.actions if a.get("epoch", 0) == epoch and "cycle" in a]
        for low, high in self.epoch_holds:
            actions += [{"op": "hold", "cycle": low, "value": 1},
                        {"op": "hold", "cycle": high, "value": 0}]
        if self.ready != 1000:
            cmds.append(f"ready {self.ready}")
        actions.sort(key=lambda a: a["cycle"])
        plan = self.forced_plan(specs)
        self.fm_enabled = plan[0] is not None
        cmds.append(f"wr {REG_CTRL:03x} {self.ctrl_value(self.fm_enabled):08x} 0")
        previous = None
        for index, (spec, (start, rate, phase)) in enumerate(zip(specs, starts)):
            when = first_arm if previous is None else previous + 400
            if spec.arm_lead:
                when = start - spec.arm_lead
            for reset in self.soft_resets(epoch):
                if previous is not None and previous < reset["cycle"] < start:
                    when = reset["cycle"] + 400
            assert when + 40 < start, "no time to arm burst %d" % index
            while actions and actions[0]["cycle"] <= when:
                cmds += self.action_commands(actions.pop(0), spec)
            cmds += [f"# burst {index}", f"at {when}"]
            if plan[index] is not None:
                for word, resp in plan[index][0]:
                    cmds.append(f"wr {REG_FM_MODE:03x} {word:08x} {resp}")
                    if resp != regs.OKAY:
                        cmds += [f"rd {REG_ERROR:03x} 00000001 00000001 0",
                                 f"wr {REG_ERROR:03x} 00000001 0"]
            if (plan[index] is not None) != self.fm_enabled:
                self.fm_enabled = plan[index] is not None
                cmds.append(f"wr {REG_CTRL:03x} {self.ctrl_value(self.fm_enabled):08x} 0")
            cmds += [f"wr {REG_FT_RATE:03x} {rate:08x} 0", f"wr {REG_FT_PHASE:03x} {phase:08x} 0",
                     f"wr {REG_FT_START:03x} {start & 0xFFFFFFFF:08x} 0",
                     f"wr {REG_FT_ARM:03x} 00000001 0"]
            previous = start
        for action in actions:
            cmds += self.action_commands(action, specs[-1])
        for action in self.actions:
            if action.get("epoch", 0) == epoch and "cycle" not in action:
                cmds += self.action_commands(action, specs[-1])
        if not any(a.get("op") == "hard_reset" and a.get("epoch", 0) == epoch
                   for a in self.actions):
            cmds += ["# drain", f"wait_events {self.case.get('drain_cycles', 400000)}",
                     f"wait_done {self.case.get('drain_cycles', 400000)}", "wait 2000"]
            checked = {"BURSTS": stats["bursts"], "CW_ACCEPTED": stats["accepted"],
                       "CW_DROPPED": stats["dropped"], "TRUNCATED": stats["truncated"],
                       "HDR_FAILED": stats["hdr_failed"]}
            if self.soft_reset(epoch) is None and epoch == 0:
                checked["EVENTS"] = stats["events"]
                checked["WIN_ERRORS"] = stats["win_errors"]
            if epoch in self.discarded:
                checked["CW_DISCARDED"] = self.discarded[epoch]
            clear = self.counter_clear(epoch)
            if clear is not None:
                # Counters restart at the clear. The event counters are left
                # out, because events arrive in nearly every cycle.
                assert not self.case.get("counters"), "counter checks after a clear"
                checked = {"BURSTS": sum(1 for index in stats["headers"]
                                         if starts[index][0] > clear)}
                for name, times in stats["times"].items():
                    checked[name] = sum(count for cycle, count in times if cycle > clear)
            for name, value in checked.items():
                cmds.append(f"rd {counter(name):03x} {value:08x} ffffffff 0")
            if self.case.get("counters") or self.case.get("register_test"):
                extra, values = regs.counter_commands(self, epoch, stats, checked)
                cmds += extra
            for name in ("CW_DECODED", "CRC_PASSED", "DEC_BUSY", "CW_DISCARDED", "EVENTS"):
                cmds.append(f"show {name} {counter(name):03x}")
            if self.case.get("register_test"):
                cmds += regs.clear_commands(values)
        return cmds

    def action_commands(self, action, spec):
        op = action["op"]
        if op == "ready":
            return [f"at {action['cycle']}", f"ready {action['permille']}"]
        if op == "hold":
            when = [f"at {action['cycle']}"] if action["cycle"] > 60 else []
            return when + [f"hold {action['value']}"]
        if op == "soft_reset":
            # hold the output after the given beat count, then reset
            cmds = ["# soft reset"]
            if "after_beats" in action:
                cmds += [f"wait_beats {action['after_beats']} 200000", "hold 1"]
            cmds += [f"at {action['cycle'] - 1}",
                     f"wr {REG_CTRL:03x} {self.ctrl_value(self.fm_enabled) | CTRL_SRST:08x} 0",
                     "wait 15",
                     f"{action.get('read', 'rd')} {REG_STATUS:03x} 00000000 00000020 0",
                     f"rd {REG_CTRL:03x} 00000000 00000002 0",
                     "wait 200", "hold 0"]
            return cmds
        if op == "hold_after_beats":
            return [f"at {action['cycle']}", f"wait_beats {action['beats']} 200000", "hold 1"]
        if op == "hard_reset":
            return ["# hard reset in mid-traffic", f"at {action['cycle']}"]
        if op == "enable":
            value = self.ctrl_value(self.fm_enabled)
            if not action["value"]:
                value &= ~CTRL_ENABLE
            return [f"at {action['cycle']}", f"wr {REG_CTRL:03x} {value:08x} 0"]
        if op == "read":
            return [f"at {action['cycle']}",
                    f"rd {action['addr']:03x} {action['value']:08x} {action['mask']:08x}"
                    f" {action.get('resp', 0)}"]
        if op == "counter_clear":
            return ["# counter clear", f"at {action['cycle']}",
                    f"wr {regs.CNT_CLEAR:03x} 00000001 0"]
        if op == "busy_mark":
            return [f"at {action['cycle']}", f"busy_mark {counter('DEC_BUSY'):03x}"]
        if op == "busy_check":
            return [f"at {action['cycle']}",
                    f"busy_check {counter('DEC_BUSY'):03x} {action['limit_permille']}"]
        raise ValueError(f"unknown action {op}")

    def forced_mode_of(self, spec):
        if spec.forced_mode is not None:
            return spec.forced_mode
        return self.forced_mode

    def forced_plan(self, specs):
        """FM_MODE writes of every burst of an epoch, and the mode it runs in.

        Each entry is None for a burst that takes its mode from the header,
        or the list of (value, response) of its writes and the mode that
        FM_MODE holds after them. A burst may carry one request or a list of
        requests written in order. The register starts from its reset value
        at every i_rst_n.
        """
        value = regs.FM_MODE_RESET
        plan = []
        for spec in specs:
            request = self.forced_mode_of(spec)
            if request is None:
                plan.append(None)
                continue
            requests = request if isinstance(request[0], (list, tuple)) else [request]
            writes, value = regs.fm_mode_writes(requests, self.max_m, value)
            plan.append((writes, regs.fm_mode_fields(value)))
        return plan

    def version(self):
        return (1 << 8) | (self.en_acq << 16) | (self.max_m << 24)

    # -------------------------------------------------------------------------
    # Codewords and records
    # -------------------------------------------------------------------------
    def assemble(self, epoch, specs, sent, stream, frames, controller):
        codewords = []
        events = []
        for number, frame in enumerate(frames):
            burst_num = controller.burst_nums.get(number)
            if frame.mode is None:
                if frame.stop == rx.STOP_HEADER:
                    head = controller.headers[number]
                    key = ("hdr", number)
                    events.append((frame.stop_cycle, key))
                    controller.event_records[key] = records.Record(
                        rec_type=records.REC_HDR_ERROR, m_code=head.m_code,
                        rate_code=head.rate_code, cw_num=0, burst_num=burst_num)
                continue
            m_code, rate_code, count = frame.mode
            per = code.symbols_per_cw(m_code)
            payload = [s for s in frame.symbols if s.field == rx.FIELD_PAYLOAD]
            first_slot = stream.burst_first[number] + HEADER_SLOT + \
                (rx.HEADER_SYMS + rx.PAD_SYMS) * rx.FRAME_SLOTS
            complete = len(payload) // per
            for index in range(min(complete, count)):
                symbols = payload[index * per:(index + 1) * per]
                estimate = chest.estimate_symbols(symbols, m_code)
                counts = np.stack([s.counts[:s.data] for s in symbols])
                last_slot = first_slot + (index + 1) * per * (code.m_of(m_code) * 5 // 4) - 1
                start_cycle = payload[index * per - 1].end_cycle + 1 if index else \
                    frame.symbols[rx.HEADER_SYMS + rx.PAD_SYMS - 1].end_cycle + 1
                cw = buffers.Codeword(
                    burst=number, number=index, m_code=m_code, rate_code=rate_code,
                    start=start_cycle, mid=symbols[per // 2].end_cycle,
                    end=symbols[-1].end_cycle + ESTIMATE_DELAY, complete=True,
                    iterations=self.iter_max, accept=symbols[-1].end_cycle + 1)
                cw.truth_last = photon.slot_cycle(stream, last_slot, end=True)
                cw.estimate = estimate
                cw.counts = counts
                codewords.append(cw)
            # A start that flushes the last pad symbol falls in the pad, which
            # abandons the burst with no record.
            in_pad = len(frame.symbols) < rx.HEADER_SYMS + rx.PAD_SYMS
            if complete < count and frame.stop in (rx.STOP_LOS, rx.STOP_START) and not in_pad:
                index = complete
                start_cycle = payload[index * per - 1].end_cycle + 1 if index else \
                    frame.symbols[rx.HEADER_SYMS + rx.PAD_SYMS - 1].end_cycle + 1

                # claims at the first beats of symbols 0 and per/2 that arrived
                rest = payload[index * per:]
                beats = [symbol.beat_cycle + 1 for symbol in rest[:per // 2 + 1:per // 2]]
                if len(rest) in (0, per // 2) and frame.partial_beat >= 0:
                    beats.append(frame.partial_beat + 1)
                cw = buffers.Codeword(
                    burst=number, number=index, m_code=m_code, rate_code=rate_code,
                    start=start_cycle, mid=beats[-1] if beats else start_cycle,
                    end=frame.stop_cycle, complete=False, claims=len(beats))
                codewords.append(cw)
                key = ("trunc", number, index)
                events.append((frame.stop_cycle + 2, key))
                controller.event_records[key] = records.Record(
                    rec_type=records.REC_TRUNCATED, m_code=m_code, rate_code=rate_code,
                    cw_num=index, burst_num=burst_num)
                # A burst that already had a dropped record ends with no
                # truncated record, so the record order below skips it.

        def beats_of(key):
            if key[0] == "cw":
                return code.data_words(codewords[key[1]].rate_code) + 1
            return 1

        holds = self.epoch_holds
        resets = self.soft_resets(epoch)
        if not resets:
            flow = buffers.simulate(codewords, events, self.max_m, self.ready / 1000.0, holds,
                                    beats_of)
            order = flow.order
        else:
            # Of the records queued before a soft reset, only those whose
            # status beat has left by then are finished. A codeword still
            # decoding or waiting is discarded and counted, and the partial
            # codeword that the reset cuts is discarded with no record.
            cuts = [reset["cycle"] for reset in resets]
            for cw in codewords:
                if not all((cw.end < cut and cw.complete) or cw.start > cut for cut in cuts):
                    cw.complete = False
            kept_events = [e for e in events
                           if all(e[0] < cut or e[0] > cut + SRST_CYCLES for cut in cuts)]
            flow = buffers.simulate(codewords, kept_events, self.max_m, self.ready / 1000.0,
                                    holds, beats_of)
            keyed = [(self.key_cycle(k, codewords, events), k) for k in flow.order]
            order = []
            discarded = 0
            low = None
            for reset, cut in zip(resets, cuts):
                before = [k for c, k in keyed if c < cut and (low is None or c > low)]
                if low is not None:
                    self.srst_margin = min(self.srst_margin,
                                           self.settled_margin(codewords, low, cut))
                kept = []
                beats = 0
                if reset.get("hold_previous"):
                    base = sum(beats_of(k) for k in order)
                    kept = self.hold_previous(reset, before, flow, codewords, beats_of, base)
                else:
                    for key in before:
                        # Without a hold, a record that has not started on the
                        # port by the reset is discarded with every later one.
                        if "after_beats" not in reset and flow.began.get(key, cut) >= cut:
                            break
                        kept.append(key)
                        beats += beats_of(key)
                        if "after_beats" in reset and beats >= reset["after_beats"]:
                            break
                discarded += sum(1 for k in before if k[0] == "cw" and k not in kept)
                order += kept
                low = cut
            self.discarded[epoch] = discarded
            self.log.append(f"epoch {epoch}: soft reset discards {discarded} accepted codewords")
            order += [k for c, k in keyed if c > cuts[-1]]
        self.drop_margin = min(self.drop_margin, flow.margin)
        self.log.append(f"epoch {epoch}: drop margin {flow.margin} cycles,"
                        f" {len(flow.dropped)} codewords dropped")

        # decode accepted codewords, grouped by mode
        accepted = [cw for cw in codewords if cw.accepted]
        groups = {}
        for cw in accepted:
            groups.setdefault((cw.m_code, cw.rate_code), []).append(cw)
        for (m_code, rate_code), group in groups.items():
            counts = np.stack([cw.counts for cw in group])
            metric = np.stack([cw.estimate.metric for cw in group])
            result = decoder.decode(counts, metric, m_code, rate_code, iterations=self.iter_max,
                                    early_stop=self.early_stop)
            for row, cw in enumerate(group):
                cw.result = {key: value[row] for key, value in result.items()}

        # records in queue order
        order, flagged, lost = regs.event_overflow(self.case.get("overflow_window"), order,
                                                   events)
        expected = []
        dropped_bursts = set()
        for key in order:
            if key[0] == "cw":
                cw = codewords[key[1]]
                record = records.codeword_record(
                    controller.burst_nums[cw.burst], cw.number, cw.m_code, cw.rate_code,
                    cw.result, cw.estimate.ns, cw.estimate.nb, cw.truth_last)
                record.sent = self.sent_user(sent, cw)
                record.latency_limit = self.latency_limit(specs, cw)
                expected.append((cw.end, record))
            elif key[0] == "drop":
                _, burst, number = key
                dropped_bursts.add(burst)
                spec_mode = frames[burst].mode
                expected.append((0, records.Record(
                    rec_type=records.REC_DROPPED, m_code=spec_mode[0], rate_code=spec_mode[1],
                    cw_num=number, burst_num=controller.burst_nums[burst])))
            elif key[0] == "trunc":
                if key[1] in dropped_bursts:
                    continue
                expected.append((0, controller.event_records[key]))
            else:
                expected.append((0, controller.event_records[key]))
            if key in flagged:
                expected[-1][1].overflow = True

        out = [record for _, record in expected]
        for record in out:
            if record.rec_type == records.REC_CODEWORD:
                sent_words = decoder.pack_words(record.sent, len(record.data))
                errors = sum(1 for x, y in zip(sent_words, record.data) if x != y)
                self.log.append(
                    f"record burst {record.burst_num} cw {record.cw_num}: crc {int(record.crc_ok)}"
                    f" iterations {record.iterations} ns {record.ns / 256:.2f}"
                    f" nb {record.nb / 4096:.4f} words differing from sent {errors}")
            else:
                self.log.append(f"record burst {record.burst_num} type {record.rec_type}"
                                f" cw {record.cw_num}")
        truth = {"slot_phase": photon.slot_phase(stream, np.arange(stream.total_cycles)),
                 "burst_first": np.array(stream.burst_first),
                 "last_slot_cycle": np.array([getattr(cw, "truth_last", -1) for cw in codewords])}
        for number, (_, _, users) in enumerate(sent):
            for index, user in enumerate(users):
                truth[f"data_b{number}_c{index}"] = np.packbits(user)
        trunc_keys = [k for k in order if k[0] == "trunc" and k[1] not in dropped_bursts]
        stats = {
            "times": {
                "CW_ACCEPTED": [(cw.end, 1) for cw in codewords if cw.accepted],
                "CW_DROPPED": [(self.key_cycle(k, codewords, events), frames[k[1]].mode[2] - k[2])
                               for k in order if k[0] == "drop"],
                "TRUNCATED": [(self.key_cycle(k, codewords, events), 1) for k in trunc_keys],
                "HDR_FAILED": [(cycle, 1) for cycle, key in events if key[0] == "hdr"],
            },
            "accepted": sum(1 for cw in codewords if cw.accepted),
            "dropped": sum(frames[b].mode[2] - n for (kind, b, n) in
                           [k for k in order if k[0] == "drop"]),
            "truncated": sum(1 for r in out if r.rec_type == records.REC_TRUNCATED),
            "hdr_failed": sum(1 for _, key in events if key[0] == "hdr"),
            "overflow": lost,
        }
        return out, truth, stats

    def settled_margin(self, codewords, low, cut):
        """Cycles from the end of the flow model's work on the codewords
        before one soft reset to the first codeword accepted after it.

        The flow model lets the codewords that a soft reset discards run to
        the end, where the block drops them at once. Records between two
        soft resets are timed right only when that work is over before the
        first of them arrives.
        """
        first = [cw.end for cw in codewords if cw.complete and low < cw.start and cw.end < cut]
        if not first:
            return 1 << 40
        ends = [max(cw.result_at, cw.out_end) for cw in codewords if cw.end < low]
        return min(first) - max(ends + [low + SRST_CYCLES])

    def hold_previous(self, reset, before, flow, codewords, beats_of, base=0):
        """Records that leave when a soft reset follows a codeword's last slot.

        The reset comes while the last codeword accepted before it is still
        decoding, so that codeword and every record behind it are discarded.
        The records ahead of it leave, and the output is held inside the last
        of them, which is then in flight when the reset starts and must be
        finished intact. The two margins say how far the flow timing is from
        either outcome.
        """
        cut = reset["cycle"]
        words = [k for k in before if k[0] == "cw"]
        position = before.index(words[-1]) if words else len(before)
        kept = before[:position]
        if kept:
            target = kept[-1]
            inside = beats_of(target) // 2 if target[0] == "cw" else beats_of(target)
            reset["after_beats"] = base + sum(beats_of(k) for k in kept[:-1]) + inside
            held = flow.began.get(target, cut) + inside / max(self.ready / 1000.0, 1e-3)
            self.srst_margin = min(self.srst_margin, int(cut - held))
        if words:
            result = codewords[words[-1][1]].result_at
            if result >= 0:
                self.srst_margin = min(self.srst_margin, result - cut)
        return list(kept)

    def latency_limit(self, specs, cw):
        """Latency bound of a codeword, 0 where none is checked.

        The steady-state bound holds at M=16. The first codewords of an M=16
        burst that follows a higher order with no gap have the transient
        bounds of the mode-change table.
        """
        if not self.case.get("latency_bounds") or cw.m_code != 0:
            return 0
        if cw.burst > 0:
            before = specs[cw.burst - 1]
            if before.m_code > 0 and specs[cw.burst].gap_slots == 0:
                if cw.number < len(MODE_CHANGE_LATENCY):
                    return MODE_CHANGE_LATENCY[cw.number]
        return STEADY_LATENCY

    @staticmethod
    def key_cycle(key, codewords, events):
        if key[0] == "cw":
            return codewords[key[1]].end
        if key[0] == "drop":
            for cw in codewords:
                if cw.burst == key[1] and cw.number == key[2]:
                    return cw.start
        for cycle, event in events:
            if event == key:
                return cycle
        return 0

    @staticmethod
    def sent_user(sent, cw):
        spec, burst, users = sent[cw.burst]
        return users[cw.number] if cw.number < len(users) else np.zeros(0, dtype=np.uint8)


# -----------------------------------------------------------------------------
# Burst controller for the receive model
# -----------------------------------------------------------------------------
class Controller:
    """Header decision and burst length, as cpd_cwbuf and cpd_ctl apply them."""

    def __init__(self, scenario, specs):
        self.scenario = scenario
        self.specs = specs
        self.burst = 0
        self.next_num = scenario.case.get("first_burst_num", 0)
        self.burst_nums = {}
        self.headers = {}
        self.event_records = {}
        self.forced = scenario.forced_plan(specs)

    def begin(self, burst):
        self.burst = burst

    def header_done(self, frame):
        header = [s for s in frame.symbols if s.field == rx.FIELD_HEADER]
        z0 = np.array([sum(int(s.counts[0]) for s in header[8 * p:8 * p + 8]) for p in range(16)])
        z1 = np.array([sum(int(s.counts[8]) for s in header[8 * p:8 * p + 8]) for p in range(16)])
        result = buffers.decode_header(z0, z1, self.scenario.max_m)
        self.headers[self.burst] = result
        self.burst_nums[self.burst] = self.next_num
        self.next_num += 1
        forced = self.forced[self.burst]
        if forced is not None:
            return forced[1]
        if not result.ok:
            return None
        return (result.m_code, result.rate_code, result.count)

    def symbol_done(self, frame, symbol):
        if symbol.field != rx.FIELD_PAYLOAD or frame.mode is None:
            return False
        m_code, _, count = frame.mode
        payload = symbol.index - frame.payload_from + 1
        return payload >= count * code.symbols_per_cw(m_code)


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main(argv=None):
    parser = argparse.ArgumentParser(description="Expand a top-level scenario.")
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    with open(args.case) as handle:
        case = json.load(handle)
    case.setdefault("name", os.path.splitext(os.path.basename(args.case))[0])
    Scenario(case, args.out).run()
    return 0


if __name__ == "__main__":
    sys.exit(main())
