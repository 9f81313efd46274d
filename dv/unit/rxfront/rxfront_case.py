#!/usr/bin/env python3
# =============================================================================
# rxfront_case.py : slot assignment test cases and reference
# =============================================================================
"""Writes stimulus and expected beats for the cpd_ingest and cpd_track testbench."""

import argparse
import os
import sys

import numpy as np

# -----------------------------------------------------------------------------
# Constants of the timing chapter
# -----------------------------------------------------------------------------
LANES = 8
TICKS_PER_SLOT = 16
TICKS_PER_WIN = 128
WIN_MOD = 8192
ONE = 1 << 24
NOMINAL = 8 * ONE
FRAME_M = 16
FRAME_L = 20
HEADER_SYMS = 128
PAD_SYMS = 8
LOOP_DELAY = 4
CORR_LIMIT = 1 << 20
# Gain schedule stages: offset, widest proportional shift, widest integral shift
GEAR = {
    "forced": (2, 5, 5),
    "preset": (2, 6, 5),
    "payload": (2, 5, 6),
}
GEAR_KI_BASE = 7
GEAR_COUNT_MAX = (1 << 16) - 1
FREQ_LIMIT = 1 << 14
LOCK_INIT = 8191
PHASE_MAX = FRAME_L * ONE - 1
COUNT_MAX = 15
RATE_LOW = 0x07FF_CB93
RATE_HIGH = 0x0800_346D
# Slowest rate hypothesis of the acquisition fold, -50 ppm
RATE_HYP_LOW = NOMINAL - 6711

FIELD_NONE, FIELD_PREAMBLE, FIELD_SYNC, FIELD_HEADER, FIELD_PAD, FIELD_PAYLOAD = range(6)

CTL_ARM = 1
CTL_MODE = 2
CTL_STOP = 4
CTL_SRST = 8
CTL_PRESET = 16
CTL_FRAME = 32
CTL_RST = 64

# Beats whose last slot completed this many windows before the end must be out
LATENCY_WINDOWS = 12

# Empty cycles the testbench runs after the last line of stimulus
DRAIN_CYCLES = 24


def clamp(value, low, high):
    return max(low, min(high, value))


# -----------------------------------------------------------------------------
# Reference
# -----------------------------------------------------------------------------
class Frame:
    """NCO, field sequence and loop of one frame, from its start to its end."""

    def __init__(self, rate, phase, cfg, mode_m, frame_id, acq=False):
        self.cfg = cfg
        self.acq = acq
        self.header_sym = None if acq else 0
        self.frame_id = frame_id
        self.rate = rate
        self.step_base = rate
        self.pos = min(phase, PHASE_MAX)
        self.sym = -1
        self.mode_m = mode_m
        self.active = True
        self.stop_target = None
        self.los = False
        self.integ = 0
        self.lock_avg = LOCK_INIT
        self.gear_stage = "preset" if acq else "forced"
        self.gear_count = 0
        self.dark_run = 0
        self.pending = {}
        self.slots = {}
        self.done_window = {}
        self.end_window = None
        self.starts = 0 if acq else 1
        self.steps = {}
        self.overlap = 0

    # Field and lengths of symbol s (s = -1 is the lead-in)
    def field(self, s):
        if s < 0:
            return FIELD_NONE
        if self.stop_target is not None and s >= self.stop_target:
            return None
        if self.header_sym is None or s < self.header_sym:
            return FIELD_SYNC
        s -= self.header_sym
        if s < HEADER_SYMS:
            return FIELD_HEADER
        if s < HEADER_SYMS + PAD_SYMS:
            return FIELD_PAD
        if self.mode_m is None:
            return None
        return FIELD_PAYLOAD

    def data_len(self, s):
        return self.mode_m if self.field(s) == FIELD_PAYLOAD else FRAME_M

    def sym_len(self, s):
        m = self.data_len(s)
        return m + m // 4

    def emits(self, s):
        return self.field(s) not in (FIELD_NONE, None)

    def add_event(self, tick):
        p = self.pos + (tick << 20) + (1 << 19)
        j = p >> 24
        s = self.sym
        length = self.sym_len(s)
        if j >= length:
            s += 1
            j -= length
        if not self.emits(s):
            return
        f = p & (ONE - 1)
        d = 2 * (f >> 19) - 31
        cnt, tsum = self.slots.get((s, j), (0, 0))
        self.slots[(s, j)] = (cnt + 1, tsum + d)

    def count(self, s, j):
        return min(COUNT_MAX, self.slots.get((s, j), (0, 0))[0])

    def gains(self, field):
        """Proportional and integral shifts of the symbol's update."""
        shift = 0
        if field == FIELD_HEADER and self.gear_stage == "preset":
            self.gear_stage = "forced"
            self.gear_count = 0
        if field == FIELD_PAYLOAD:
            shift = (self.mode_m // FRAME_M).bit_length() - 1
            if shift > 0 and self.gear_stage != "payload":
                self.gear_stage = "payload"
                self.gear_count = 0
        offset, kp_wide, ki_wide = GEAR[self.gear_stage]
        step = max(self.gear_count.bit_length() - 1, 0) - offset
        kp = min(self.cfg["kp"], max(kp_wide, step))
        ki = min(self.cfg["ki"] + shift, max(ki_wide, 2 * step - GEAR_KI_BASE + shift))
        return kp, ki

    def symbol_end(self, s):
        field = self.field(s)
        if field not in (FIELD_SYNC, FIELD_HEADER, FIELD_PAYLOAD):
            return
        m = self.data_len(s)
        best_j = 0
        for j in range(m):
            if self.count(s, j) > self.count(s, best_j):
                best_j = j
        best_count = self.count(s, best_j)

        def tsum(j):
            return self.slots.get((s, j), (0, 0))[1]

        pulse = tsum(best_j)
        if best_j in (0, m - 1):
            e = 4 * pulse if field == FIELD_SYNC else pulse
        else:
            e = pulse + 128 * (self.count(s, best_j + 1) - self.count(s, best_j - 1))
        if sum(self.count(s, j) == best_count for j in range(m)) > 1:
            e = 0
            pulse = 0
        cfg = self.cfg
        kp, ki = self.gains(field)
        corr = clamp((e << 16) >> kp, -CORR_LIMIT, CORR_LIMIT)
        self.integ = clamp(self.integ - ((e << 14) >> ki), -FREQ_LIMIT << 8, FREQ_LIMIT << 8)
        self.lock_avg = self.lock_avg + abs(pulse) - (self.lock_avg >> 4)
        if self.lock_avg <= cfg["lock_thr"]:
            self.gear_count = min(self.gear_count + 1, GEAR_COUNT_MAX)
        step = self.rate + (self.integ >> 8)
        self.pending[s + LOOP_DELAY] = (step - corr, step)
        dark = best_count < cfg["los_level"]
        self.dark_run = self.dark_run + 1 if dark else 0
        if cfg["los_syms"] and self.dark_run >= cfg["los_syms"] and self.stop_target is None:
            self.stop_target = s + LOOP_DELAY
            self.los = True

    def next_step(self):
        """Step of the coming window, with a correction due in it."""
        return self.pending[self.sym][0] if self.sym in self.pending else self.step_base

    def carries(self):
        """The last tick of the coming window lies past its first open slot."""
        last = (self.pos + (127 << 20) + (1 << 19)) >> 24
        return last > (self.pos + self.next_step()) >> 24

    def window(self, window, ticks):
        for tick in ticks:
            self.add_event(tick)

        step = self.step_base
        if self.sym in self.pending:
            step, self.step_base = self.pending.pop(self.sym)
        start_int = self.pos >> 24
        new_pos = self.pos + step

        # Events past the first slot of the next window
        self.steps[step] = self.steps.get(step, 0) + 1
        for tick in ticks:
            if (self.pos + (tick << 20) + (1 << 19)) >> 24 > new_pos >> 24:
                self.overlap += 1
        length = self.sym_len(self.sym)
        for k in range(start_int, new_pos >> 24):
            if k < length:
                self.done_window[(self.sym, k)] = window
            else:
                self.done_window[(self.sym + 1, k - length)] = window
        if (new_pos >> 24) >= length:
            new_pos -= length * ONE
            self.symbol_end(self.sym)
            self.sym += 1
            if self.field(self.sym) is None:
                self.active = False
                self.end_window = window
        self.pos = new_pos

    def beats(self):
        out = []
        s = 0
        while self.emits(s) and all(
            (s, j) in self.done_window for j in range(self.data_len(s))
        ):
            m = self.data_len(s)
            length = self.sym_len(s)
            guard_done = all((s, j) in self.done_window for j in range(m, length))
            guard = sum(self.count(s, j) for j in range(m, length))
            for b in range(m // 8):
                last = b == m // 8 - 1
                if last and not guard_done:
                    break
                slots = range(8 * b, 8 * b + 8)
                done = max(self.done_window[(s, j)] for j in slots)
                if last:
                    done = max([done] + [self.done_window[(s, j)] for j in range(m, length)])
                counts = [self.count(s, j) for j in slots]
                out.append(
                    dict(
                        counts=counts,
                        first=int(b == 0),
                        last=int(last),
                        field=self.field(s),
                        guard=guard if last else 0,
                        done=done,
                        frame=self.frame_id,
                    )
                )
            s += 1
        return out


def reference(cfg, cycles, base=0, shape=None):
    """Runs the chapter's rules over the cycle list. Returns beats and totals.

    shape(t, frame, cycles), when given, may rewrite the events of cycle t and
    the controls of later cycles from the state of the running frame.
    """
    frames = []
    frame = None
    pending = None
    fired = None
    evt = 0
    err = 0
    cutoffs = []
    counted = []
    for t, cyc in enumerate(cycles):
        ctl = cyc["ctl"]
        counted.append((0, 0))
        if ctl & CTL_RST:
            # The event counters lose the two cycles still in their pipeline
            for back in (1, 2):
                evt -= counted[t - back][0]
                err -= counted[t - back][1]
                counted[t - back] = (0, 0)
        if ctl & (CTL_SRST | CTL_RST):
            if frame is not None and frame.active:
                frame.active = False
                cutoffs.append((frame, t))
            pending = None
            continue
        # A stop in the cycle after a forced start belongs to the frame that
        # the start ended
        if ctl & CTL_STOP and frame is not None and frame.active and fired != t - 1:
            frame.active = False
            cutoffs.append((frame, t))
        if pending is not None and pending[2] == (t + base) % (1 << 32):
            fired = t
            if frame is not None and frame.active:
                frame.active = False
                cutoffs.append((frame, t))
            frame = Frame(pending[0], pending[1], cfg, None, len(frames))
            frames.append(frame)
            pending = None
        if ctl & CTL_ARM and cfg["ft_en"]:
            pending = (cyc["arm"][0], cyc["arm"][1], cyc["arm"][2])
        if ctl & CTL_PRESET and not cfg["ft_en"]:
            if frame is not None and frame.active:
                frame.active = False
                cutoffs.append((frame, t))
            frame = Frame(cyc["arm"][0], cyc["arm"][1], cfg, None, len(frames), acq=True)
            frames.append(frame)
        if ctl & CTL_FRAME and frame is not None and frame.active and frame.acq:
            if frame.header_sym is None and frame.field(frame.sym) in (FIELD_NONE, FIELD_SYNC):
                frame.header_sym = frame.sym + 1
                frame.starts += 1
        if ctl & CTL_MODE and frame is not None and frame.active:
            if frame.field(frame.sym) in (FIELD_HEADER, FIELD_PAD):
                frame.mode_m = cfg["mode_m"]
        if shape is not None:
            shape(t, frame, cycles)
        ticks = []
        for valid, ts in cyc["lanes"]:
            if not valid:
                continue
            if (ts >> 7) != (t + base) % WIN_MOD:
                err += 1
                counted[t] = (counted[t][0], counted[t][1] + 1)
                continue
            evt += 1
            counted[t] = (counted[t][0] + 1, counted[t][1])
            ticks.append(ts & 127)
        if frame is not None and frame.active:
            frame.window(t, ticks)
    beats = []
    for fr in frames:
        cut = next((c for f, c in cutoffs if f is fr), None)
        end = len(cycles) if cut is None else cut
        fb = [b for b in fr.beats() if cut is None or b["done"] < cut]
        for b in fb:
            b["must"] = int(b["done"] <= end - LATENCY_WINDOWS)
        beats.extend(fb)
    return dict(beats=beats, evt=evt, err=err, frames=frames)


# -----------------------------------------------------------------------------
# Stimulus shaped from the reference state
# -----------------------------------------------------------------------------
def slot_ticks(pos, rel):
    """Ticks of a window at position pos that fall in its slot rel."""
    return [tau for tau in range(TICKS_PER_WIN)
            if ((pos + (tau << 20) + (1 << 19)) >> 24) - (pos >> 24) == rel]


def lanes_at(t, base, ticks):
    win = (t + base) % WIN_MOD
    return [(1, (win << 7) | tick) for tick in ticks]


class CarryFill:
    """Fills the slot carried past a short window from both of its windows.

    Every lane of a window whose last tick lies past its open slot holds an
    event at tick 127, and every lane of the next window an event of its
    slot 1, so that the carried slot takes 16 events and saturates.
    """

    def __init__(self, p, stimulus):
        self.base = p["base"]
        self.stimulus = stimulus
        self.follow = False
        self.hits = 0
        self.data_hits = 0

    def __call__(self, t, frame, cycles):
        if t >= self.stimulus or frame is None or not frame.active:
            self.follow = False
            return
        if self.follow:
            self.follow = False
            ticks = slot_ticks(frame.pos, 1)
            cycles[t]["lanes"] = lanes_at(t, self.base, (ticks * LANES)[:LANES])
            s, j = frame.sym, (frame.pos >> 24) + 1
            if j >= frame.sym_len(s):
                s, j = s + 1, j - frame.sym_len(s)
            self.hits += 1
            self.data_hits += int(frame.emits(s) and j < frame.data_len(s))
        elif frame.carries():
            cycles[t]["lanes"] = lanes_at(t, self.base, [TICKS_PER_WIN - 1] * LANES)
            self.follow = True


class WatchPreset:
    """Acquisition presets in a running payload, each just after a short window.

    The short window holds four events in its open slot and four at tick
    127, past that slot. The preset comes 1, 2 or 3 cycles later, so that
    the load finds that window, its open slot and its carried slot in each
    stage of cpd_ingest. Each new frame gets its frame pulse and mode, and
    the next preset waits for its payload.
    """

    OFFSETS = (3, 2, 1)
    SETTLE_SYMS = 40
    FRAME_DELAY = 50
    MODE_DELAY = 100

    def __init__(self, p, stimulus, rng):
        self.base = p["base"]
        self.rate = p["rate_word"]
        self.stimulus = stimulus
        self.rng = rng
        self.count = p["presets"]
        self.after = 0
        self.placed = []

    def __call__(self, t, frame, cycles):
        if len(self.placed) >= self.count or t < self.after or frame is None or not frame.active:
            return
        if frame.header_sym is None or frame.field(frame.sym) != FIELD_PAYLOAD:
            return
        if frame.sym - frame.header_sym - HEADER_SYMS - PAD_SYMS < self.SETTLE_SYMS:
            return
        offset = self.OFFSETS[len(self.placed) % len(self.OFFSETS)]
        at = t + offset
        if not frame.carries() or at + self.FRAME_DELAY + self.MODE_DELAY >= self.stimulus:
            return
        done = ((frame.pos + frame.next_step()) >> 24) - (frame.pos >> 24)
        ticks = slot_ticks(frame.pos, done)[:LANES // 2] + [TICKS_PER_WIN - 1] * (LANES // 2)
        cycles[t]["lanes"] = lanes_at(t, self.base, ticks)
        phase = int(self.rng.integers(0, FRAME_L * ONE))
        cycles[at]["ctl"] |= CTL_PRESET
        cycles[at]["arm"] = (self.rate, phase, 0)
        cycles[at + self.FRAME_DELAY]["ctl"] |= CTL_FRAME
        cycles[at + self.FRAME_DELAY + self.MODE_DELAY]["ctl"] |= CTL_MODE
        self.placed.append((t, offset))
        self.after = at + 1


# -----------------------------------------------------------------------------
# Photon stream
# -----------------------------------------------------------------------------
def burst_symbols(rng, mode_m, payload_syms):
    """(slot offset, symbol length, pulse slot or None) from header slot 0."""
    syms = []
    offset = 0
    bits = rng.integers(0, 2, 16)
    for i in range(HEADER_SYMS):
        syms.append((offset, FRAME_L, 8 * int(bits[i // 8])))
        offset += FRAME_L
    for _ in range(PAD_SYMS):
        syms.append((offset, FRAME_L, None))
        offset += FRAME_L
    length = mode_m + mode_m // 4
    for _ in range(payload_syms):
        syms.append((offset, length, int(rng.integers(0, mode_m))))
        offset += length
    return syms, offset


def photon_ticks(rng, p):
    """Receiver tick times of the events of one burst plus background."""
    slot_ticks = TICKS_PER_SLOT / (1.0 + p["eps_ppm"] * 1e-6)
    syms, total_slots = burst_symbols(rng, p["mode_m"], p["payload_syms"])
    times = []
    for i in range(p["pre_syms"]):
        syms.append(((i - p["pre_syms"]) * FRAME_L, FRAME_L, int(rng.integers(0, FRAME_M))))
    for offset, _, pulse in syms:
        if pulse is None:
            continue
        n = rng.poisson(p["ns"])
        start = p["t_header"] + (offset + pulse) * slot_ticks
        times.extend(start + rng.uniform(0.0, slot_ticks, n))
    span = p["cycles"] * TICKS_PER_WIN
    n_bg = rng.poisson(p["nb"] * span / TICKS_PER_SLOT)
    times.extend(rng.uniform(0.0, span, n_bg))
    return np.floor(np.array(times)).astype(np.int64), syms


def build_cycles(rng, p, ticks):
    ticks = ticks[(ticks >= 0) & (ticks < p["cycles"] * TICKS_PER_WIN)]
    per_window = [[] for _ in range(p["cycles"])]
    for tick in rng.permutation(ticks):
        per_window[tick // TICKS_PER_WIN].append(int(tick))
    cycles = []
    for t in range(p["cycles"]):
        if p["edge"]:
            per_window[t] = [t * TICKS_PER_WIN + TICKS_PER_WIN - 1] + per_window[t]
        events = per_window[t][:LANES]
        lanes = []
        order = rng.permutation(LANES)
        slot_of = {int(order[i]): events[i] for i in range(len(events))}
        for lane in range(LANES):
            if lane in slot_of:
                tick = slot_of[lane]
                win = (t + p["base"]) % WIN_MOD
                if rng.random() < p["wrong_win"]:
                    win = (win + int(rng.integers(1, WIN_MOD))) % WIN_MOD
                lanes.append((1, (win << 7) | (tick % TICKS_PER_WIN)))
            else:
                lanes.append((0, int(rng.integers(0, 1 << 20))))
        cycles.append(dict(lanes=lanes, ctl=0, arm=(0, 0, 0)))
    return cycles


def forced_start(p, t_header, rate):
    """Start window and phase that put header slot 0 at tick t_header."""
    start = t_header // TICKS_PER_WIN - 1
    lead = t_header - start * TICKS_PER_WIN
    phase = FRAME_L * ONE - (lead * rate) // TICKS_PER_WIN + p.get("phase_error", 0)
    return start, phase


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
BASE = dict(
    mode_m=16,
    eps_ppm=0.0,
    rate_ppm=0.0,
    ns=3.0,
    nb=0.02,
    payload_syms=300,
    wrong_win=0.0,
    t_header=1000,
    phase_error=0,
    kp=8,
    ki=8,
    lock_thr=0x200,
    los_syms=24,
    los_level=2,
    give_mode=True,
    extra=[],
    tail=400,
    base=0,
    pre_syms=0,
    ft_en=1,
    seed=1,
    rate_word=None,
    edge=False,
    shape=None,
    presets=0,
)

CASES = {
    "basic": dict(),
    "wrap": dict(base=(1 << 32) - 700, need="wrap"),
    "ppm_pos": dict(eps_ppm=50.0, rate_ppm=50.0, payload_syms=1400, kp=15, ki=15, need="slip9"),
    "ppm_neg": dict(eps_ppm=-50.0, rate_ppm=-50.0, payload_syms=1400, kp=15, ki=15,
                    need="slip7"),
    "m32": dict(mode_m=32, eps_ppm=50.0, rate_ppm=50.0, payload_syms=500),
    "m64": dict(mode_m=64, eps_ppm=-50.0, rate_ppm=-50.0, payload_syms=300),
    "m128": dict(mode_m=128, eps_ppm=50.0, rate_ppm=50.0, payload_syms=250),
    "full": dict(nb=0.9, ns=4.0, need="full"),
    "winerr": dict(wrong_win=0.1, need="winerr"),
    "sat": dict(ns=40.0, nb=0.0, need="sat"),
    "mode64": dict(mode_m=64, payload_syms=120),
    "nomode": dict(give_mode=False, need="nomode"),
    "los": dict(payload_syms=200, los_syms=12, need="los"),
    "pullin": dict(phase_error=-int(0.3 * ONE), eps_ppm=20.0, rate_ppm=0.0, payload_syms=1500,
                   ns=4.0, tail=-100, need="pullin"),
    "restart": dict(payload_syms=60, extra=["restart"], need="restart"),
    "srst": dict(payload_syms=60, extra=["srst"], need="srst"),
    "rst": dict(payload_syms=60, extra=["rst"], wrong_win=0.05, need="rst"),
    "stop": dict(payload_syms=60, extra=["stop"], need="stop"),
    "stoplate": dict(payload_syms=60, extra=["stoplate"], need="stop"),
    "acq": dict(ft_en=0, pre_syms=60, t_header=25000, eps_ppm=-30.0, rate_ppm=-25.0,
                need="acq"),
    "limit_low": dict(rate_word=RATE_LOW, eps_ppm=-50.0, kp=0, ki=0, ns=6.0, edge=True,
                      payload_syms=3000, need="overlap"),
    "limit_high": dict(rate_word=RATE_HIGH, eps_ppm=50.0, kp=0, ki=0, ns=6.0, edge=True,
                       payload_syms=3000, need="step_max"),
    "carry_sat": dict(mode_m=32, rate_word=RATE_LOW, eps_ppm=-50.0, kp=0, ki=0, ns=12.0,
                      nb=0.05, payload_syms=1500, shape="carry", need="carry_sat"),
    "watch": dict(mode_m=32, ft_en=0, pre_syms=60, t_header=25000, rate_word=RATE_HYP_LOW,
                  eps_ppm=-50.0, kp=0, ki=0, ns=12.0, nb=0.05, payload_syms=800, los_syms=0,
                  shape="watch", presets=4, need="watch"),
}


def make_case(name, overrides=None):
    p = dict(BASE)
    p.update(CASES[name])
    p.update(overrides or {})
    rng = np.random.default_rng(p["seed"] + sum(map(ord, name)))
    length = p["mode_m"] + p["mode_m"] // 4
    burst_slots = (HEADER_SYMS + PAD_SYMS) * FRAME_L + p["payload_syms"] * length
    second = any(x in p["extra"] for x in ("restart", "srst", "rst", "stop", "stoplate"))
    second_header = p["t_header"] + burst_slots * TICKS_PER_SLOT + 237
    last_header = second_header if second else p["t_header"]
    p["cycles"] = last_header // TICKS_PER_WIN + burst_slots // 8 + p["tail"]
    rate = NOMINAL + round(NOMINAL * p["rate_ppm"] * 1e-6)
    if p["rate_word"] is not None:
        rate = p["rate_word"]
    ticks, _ = photon_ticks(rng, p)
    cycles = build_cycles(rng, p, ticks)

    def arm(cycle, rate_word, phase_word, start_window):
        cycles[cycle]["ctl"] |= CTL_ARM
        cycles[cycle]["arm"] = (rate_word, phase_word, (start_window + p["base"]) % (1 << 32))

    def give_mode(start_window, header_tick):
        # Mode during pad symbol 2
        pad_tick = header_tick + (HEADER_SYMS + 2) * FRAME_L * TICKS_PER_SLOT
        cycles[pad_tick // TICKS_PER_WIN + 2]["ctl"] |= CTL_MODE

    if p["ft_en"]:
        start, phase = forced_start(p, p["t_header"], rate)
        arm(start - 5, rate, phase, start)
    else:
        # Preset ten symbols into the sync symbols, frame just ahead of the header
        slot_ticks = TICKS_PER_SLOT / (1.0 + p["eps_ppm"] * 1e-6)
        t_first = p["t_header"] - p["pre_syms"] * FRAME_L * slot_ticks
        start = int(t_first + 10 * FRAME_L * slot_ticks) // TICKS_PER_WIN
        position = ((start * TICKS_PER_WIN - t_first) / slot_ticks) % FRAME_L
        cycles[start]["ctl"] |= CTL_PRESET
        cycles[start]["arm"] = (rate, int(position * ONE), 0)
        cycles[p["t_header"] // TICKS_PER_WIN - 1]["ctl"] |= CTL_FRAME
    if p["give_mode"]:
        give_mode(start, p["t_header"])

    # Second burst, started while the first frame still runs
    if second:
        if "srst" in p["extra"] or "rst" in p["extra"]:
            reset_at = second_header // TICKS_PER_WIN - 300
            for c in range(reset_at, reset_at + 3):
                cycles[c]["ctl"] |= CTL_SRST if "srst" in p["extra"] else CTL_RST
        if "stop" in p["extra"]:
            cycles[second_header // TICKS_PER_WIN - 300]["ctl"] |= CTL_STOP
        s2, ph2 = forced_start(p, second_header, rate)
        arm(s2 - 20, rate, ph2, s2)
        if "stoplate" in p["extra"]:
            cycles[s2 + 1]["ctl"] |= CTL_STOP
        give_mode(s2, second_header)
        ticks2, _ = photon_ticks(rng, dict(p, t_header=second_header, nb=0.0))
        extra = [[] for _ in range(p["cycles"])]
        for tick in ticks2[ticks2 < p["cycles"] * TICKS_PER_WIN]:
            extra[tick // TICKS_PER_WIN].append(int(tick))
        for t, ev in enumerate(extra):
            free = [i for i, (v, _) in enumerate(cycles[t]["lanes"]) if not v]
            for lane, tick in zip(free, ev):
                win = (t + p["base"]) % WIN_MOD
                cycles[t]["lanes"][lane] = (1, (win << 7) | (tick % TICKS_PER_WIN))

    cfg = dict(kp=p["kp"], ki=p["ki"], lock_thr=p["lock_thr"], los_syms=p["los_syms"],
               los_level=p["los_level"], mode_m=p["mode_m"], ft_en=p["ft_en"])
    shape = None
    if p["shape"] == "carry":
        shape = CarryFill(p, len(cycles))
    elif p["shape"] == "watch":
        shape = WatchPreset(p, len(cycles), rng)
    idle = dict(lanes=[(0, 0)] * LANES, ctl=0, arm=(0, 0, 0))
    result = reference(cfg, cycles + [idle] * DRAIN_CYCLES, p["base"], shape)
    result["shape"] = shape
    return p, cfg, cycles, result


def check_needs(name, p, cycles, result):
    """Fails when the stimulus misses the corner it was built for."""
    frames = result["frames"]
    need = p.get("need")
    fr = frames[0]
    if need in ("slip9", "slip7"):
        want = 9 if need == "slip9" else 7
        hits = 0
        wraps = {}
        for (s, j), w in fr.done_window.items():
            wraps.setdefault(w, []).append((s, j))
        for w, slots in wraps.items():
            if len(slots) == want and len({s for s, _ in slots}) == 2:
                hits += 1
        return hits > 0, f"{hits} windows of {want} slots across a symbol boundary"
    if need == "wrap":
        return p["base"] + len(cycles) > (1 << 32), "time base wraps during the burst"
    if need == "full":
        full = sum(1 for c in cycles if all(v for v, _ in c["lanes"]))
        return full > 100, f"{full} cycles with all lanes valid"
    if need == "winerr":
        return result["err"] > 50, f"{result['err']} wrong window numbers"
    if need == "sat":
        sat = sum(1 for (s, j), (n, _) in fr.slots.items() if n > COUNT_MAX)
        return sat > 10, f"{sat} saturated slots"
    if need == "nomode":
        return (fr.end_window is not None and not fr.los
                and fr.sym == HEADER_SYMS + PAD_SYMS), "frame ends after the pad"
    if need == "los":
        return fr.los and fr.end_window is not None, "loss of signal"
    if need == "pullin":
        # Mean timing of the pulse photons in the last 200 payload symbols
        late = [fr.slots.get((s, j), (0, 0)) for (s, j) in fr.slots
                if s > fr.sym - 200 and fr.field(s) == FIELD_PAYLOAD and fr.count(s, j) >= 3]
        n = sum(c for c, _ in late)
        mean = sum(t for _, t in late) / max(n, 1) / 64.0
        return abs(mean) < 0.05 and n > 100, f"mean pulse offset {mean:+.4f} slot over {n} events"
    if need == "acq":
        # The header must begin where the transmitter put it
        syncs = fr.header_sym
        return (syncs is not None and fr.starts == 1 and fr.sym > syncs + HEADER_SYMS + PAD_SYMS
                and 45 <= syncs <= 51), f"{syncs} sync symbols before the header"
    if need in ("overlap", "step_max"):
        # Largest correction and frequency term at the register limit of R
        sign = 1 if need == "overlap" else -1
        extreme = p["rate_word"] - sign * ((FREQ_LIMIT) + CORR_LIMIT)
        hits = fr.steps.get(extreme, 0)
        if need == "overlap":
            return hits > 50 and fr.overlap > 20, \
                f"{hits} windows at the shortest step, {fr.overlap} events in the overlap"
        return hits > 50, f"{hits} windows at the longest step"
    if need == "carry_sat":
        shape = result["shape"]
        return shape.data_hits >= 20, \
            f"{shape.hits} carried slots filled to 16 events, {shape.data_hits} of them data slots"
    if need == "watch":
        placed = result["shape"].placed
        offsets = sorted({offset for _, offset in placed})
        payload = sum(1 for fr in frames if fr.mode_m and fr.header_sym is not None
                      and fr.sym > fr.header_sym + HEADER_SYMS + PAD_SYMS)
        return offsets == sorted(WatchPreset.OFFSETS) and payload == len(frames), \
            f"{len(placed)} presets at offsets {offsets} after a short window, " \
            f"{payload} of {len(frames)} frames reach the payload"
    if need in ("restart", "srst", "rst", "stop"):
        return len(frames) == 2 and frames[1].sym > HEADER_SYMS + PAD_SYMS, "second frame runs"
    return True, "no corner"


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def write_case(out, p, cfg, cycles, result):
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "config.txt"), "w") as f:
        f.write(f"{len(cycles)} {DRAIN_CYCLES} {p['base']} {p['ft_en']} {p['kp']} {p['ki']} {p['lock_thr']} "
                f"{p['los_syms']} {p['los_level']} {int(np.log2(p['mode_m'] // 16))}\n")
    with open(os.path.join(out, "cycles.txt"), "w") as f:
        for c in cycles:
            mask = sum(v << i for i, (v, _) in enumerate(c["lanes"]))
            ts = " ".join(f"{t:05x}" for _, t in c["lanes"])
            rate, phase, start = c["arm"]
            f.write(f"{mask:02x} {ts} {c['ctl']:x} {rate:08x} {phase:08x} {start:08x}\n")
    frames = result["frames"]
    last = frames[-1]
    lock = int(last.active and last.lock_avg <= p["lock_thr"])
    los = sum(int(fr.los) for fr in frames)
    starts = sum(fr.starts for fr in frames)
    with open(os.path.join(out, "expect.txt"), "w") as f:
        f.write(f"{len(result['beats'])} {result['evt']} {result['err']} {los} {starts} "
                f"{lock}\n")
        for b in result["beats"]:
            word = sum(c << (4 * i) for i, c in enumerate(b["counts"]))
            f.write(f"{word:08x} {b['first']} {b['last']} {b['field']} {b['guard']:03x} "
                    f"{b['frame']} {b['must']}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    # Slide the burst against the windows until the corner case occurs
    slide = CASES[args.case].get("need") in ("slip9", "slip7")
    for attempt in range(40 if slide else 1):
        overrides = dict(t_header=BASE["t_header"] + 23 * attempt) if slide else {}
        p, cfg, cycles, result = make_case(args.case, overrides)
        ok, what = check_needs(args.case, p, cycles, result)
        if ok:
            break
    print(f"{args.case}: {len(cycles)} cycles, {len(result['beats'])} beats, "
          f"{result['evt']} events, {result['err']} dropped, {what}")
    if not ok:
        print(f"{args.case}: stimulus misses its corner ({what})")
        return 1
    write_case(args.out, p, cfg, cycles, result)
    return 0


if __name__ == "__main__":
    sys.exit(main())
