#!/usr/bin/env python3
# =============================================================================
# acq_case.py : acquisition cases, photon streams and result checks
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from cpd_model import code, photon  # noqa: E402

import acq_ref  # noqa: E402

FE_LANES       = 8
TICKS_PER_WIN  = 128
ENABLE_CYCLE   = 8
FIELD_NONE     = 0
FIELD_PAYLOAD  = 5
FRAME_SLOTS    = 20
MARKER_31      = (code.PREAMBLE_SYMS + 31) * FRAME_SLOTS
PHASE_TOL      = 0.5
FRAME_LOW      = 10.0 - 0.75
FRAME_HIGH     = 19.0 + 0.75
LONG_SYMBOLS   = 8000
TRUNC_SYMBOLS  = (1500, 3000)
TRUNC_GAP      = 200
CUT_PREAMBLE   = 480
CUT_GAP        = 600
END_TAIL       = 24000
TAIL_LEAD      = 5
TAIL_SECOND    = 20
FLOOR_NS       = 0.5
WEAKER_GAP     = 200
BUDGET_SYMBOLS = 403
HDRTAIL_LEFT   = (160, 200)
LOCK_HOLD      = 4
LEAD_SLIP      = -1
LEAD_FOLD      = -2
NO_RESETS      = (0, 0, 0, 0, 0, 0)
LOCK_CASES     = ("ppm0", "ppm_pos", "ppm_neg", "slip_pos", "slip_neg", "nb0", "stop")


# -----------------------------------------------------------------------------
# Bursts
# -----------------------------------------------------------------------------
def payload(m_code, rng, symbols=None, zero=False, codewords=1):
    """Codewords of scrambled user data, or a short run of random symbols."""
    if symbols is not None:
        return [rng.integers(0, code.m_of(m_code), symbols)]
    out = []
    for _ in range(codewords):
        user = np.zeros(code.k_of(2), dtype=np.uint8) if zero else code.random_user_bits(rng, 2)
        out.append(code.encode_codeword(user, m_code, 2))
    return out


def burst(m_code, cws, gap=0, keep=None, marker=True, count=None):
    pulses, lengths = code.burst_symbols(m_code, 2, cws, count=count)
    if not marker:
        first = code.PREAMBLE_SYMS
        pulses[first:first + code.SYNC_SYMS] = 0
    if keep is not None:
        pulses, lengths = pulses[:keep], lengths[:keep]
    return photon.Burst(sym_slots=lengths, pulse=pulses, gap_before=gap)


def frame_symbols():
    return code.PREAMBLE_SYMS + code.SYNC_SYMS + code.HEADER_BITS * code.HEADER_REPEAT + code.PAD_SYMS


def level_case(case):
    """PPM order, ns and nb of a name such as pay_m64_ns12_nb05."""
    _, m, ns, nb = case.split("_")
    return {16: 0, 32: 1, 64: 2, 128: 3}[int(m[1:])], float(ns[2:]), int(nb[2:]) / 100


def watched_codewords(mode):
    """Codewords that make a payload of at least LONG_SYMBOLS symbols."""
    per = code.symbols_per_cw(mode)
    return -(-LONG_SYMBOLS // per)


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def build(case, seed):
    """Returns bursts, link, lead slots, start tick fraction, mode, tail and notes."""
    rng = photon.named_rng(f"acq-{case}-{seed}")
    link = photon.Link(ns=2.0, nb=0.05, ppm=0.0)
    lead = int(rng.integers(0, 8000))
    mode = 0
    count = 1
    tail = 2000
    expect = {"frames": 1, "misses": 0, "new": 0, "resets": NO_RESETS}
    if case.startswith("pay_"):
        mode, link.ns, link.nb = level_case(case)
        link.ppm = float(rng.uniform(-50, 50))
        count = watched_codewords(mode)
        symbols = count * code.symbols_per_cw(mode)
        bursts = [burst(mode, payload(mode, rng, symbols=symbols), count=count)]
        tail = 256
    elif case.startswith("trunc_"):
        mode, link.ns, link.nb = level_case(case)
        link.ppm = float(rng.uniform(-50, 50))
        count = watched_codewords(mode)
        keep = frame_symbols() + int(rng.integers(*TRUNC_SYMBOLS))
        first = burst(mode, payload(mode, rng, symbols=count * code.symbols_per_cw(mode)),
                      count=count, keep=keep)
        # A gap shorter than a loss of signal leaves the watch to end the burst
        second = burst(mode, payload(mode, rng, symbols=400),
                       gap=int(rng.integers(0, TRUNC_GAP)))
        bursts = [first, second]
        expect = {"frames": 2, "misses": 0, "new": None, "resets": NO_RESETS}
        tail = 256
    elif case == "ppm0":
        bursts = [burst(0, payload(0, rng, symbols=400))]
    elif case in ("ppm_pos", "ppm_neg"):
        link.ppm = 50.0 if case == "ppm_pos" else -50.0
        bursts = [burst(0, payload(0, rng, symbols=400))]
    elif case in ("slip_pos", "slip_neg"):
        link.ppm = 50.0 if case == "slip_pos" else -50.0
        lead = LEAD_SLIP
        bursts = [burst(0, payload(0, rng, symbols=400))]
    elif case == "full8":
        link.ns, link.nb = 3.0, 1.2
        bursts = [burst(0, payload(0, rng, symbols=400))]
    elif case == "winerr":
        link.nb = 0.3
        bursts = [burst(0, payload(0, rng, symbols=400))]
    elif case == "nb0":
        link.nb = 0.0
        link.ppm = float(rng.uniform(-50, 50))
        bursts = [burst(0, payload(0, rng, symbols=400))]
    elif case == "bgonly":
        bursts = [photon.Burst(sym_slots=np.full(4000, 20), pulse=np.full(4000, -1))]
        expect = {"frames": 0, "misses": None, "new": 0, "resets": NO_RESETS}
    elif case == "miss":
        bursts = [burst(0, payload(0, rng, symbols=400), marker=False)]
        expect = {"frames": 0, "misses": None, "new": 0, "resets": NO_RESETS}
    elif case.startswith("watch"):
        mode = {"watch16": 0, "watch32": 1, "watch64": 2, "watch128": 3}[case]
        link.ppm = float(rng.uniform(-50, 50))
        bursts = [burst(mode, payload(mode, rng, zero=True))]
        tail = 256
    elif case in ("follow16", "follow128"):
        # A new burst right after the declared end of the first one
        mode = 0 if case == "follow16" else 3
        link.ppm = float(rng.uniform(-50, 50))
        first = burst(mode, payload(mode, rng, symbols=code.symbols_per_cw(mode)), count=1)
        second = burst(0, payload(0, rng, symbols=400), gap=int(rng.integers(0, TRUNC_GAP)))
        bursts = [first, second]
        expect = {"frames": 2, "misses": 0, "new": 0, "resets": NO_RESETS,
                  "stop_symbols": code.symbols_per_cw(mode)}
        tail = 256
    elif case.startswith(("end_", "next_")):
        # Codewords at M = 16 stopped at their declared length, then
        # background alone or a new burst at the same level
        fields = case.split("_")
        link.ns = float(fields[1][2:])
        count = int(fields[2][1:])
        link.ppm = float(rng.uniform(-50, 50))
        symbols = count * code.symbols_per_cw(0)
        bursts = [burst(0, payload(0, rng, symbols=symbols), count=count)]
        expect = {"frames": 1, "misses": 0, "new": 0, "resets": NO_RESETS, "presets": 1,
                  "stop_symbols": symbols}
        tail = END_TAIL
        if case.startswith("next_"):
            link.nb = 0.02
            gap = int(fields[3][1:]) + int(rng.integers(0, TRUNC_GAP))
            bursts.append(burst(0, payload(0, rng, symbols=400), gap=gap))
            expect.update(frames=2, presets=2)
            tail = 256
        else:
            link.nb = int(fields[3][2:]) / 100
    elif case.startswith(("weaker_", "weakerlos_")):
        # A dimmer burst soon after the declared end of a brighter one. The
        # weaker_ cases stop the NCO at that end, the weakerlos_ cases leave
        # it to loss of signal, which the new burst may come before.
        link.ppm = float(rng.uniform(-50, 50))
        symbols = code.symbols_per_cw(0)
        first = burst(0, payload(0, rng, symbols=symbols), count=1)
        first.ns = float(case.split("_")[1][2:])
        second = burst(0, payload(0, rng, symbols=400),
                       gap=int(rng.integers(0, WEAKER_GAP * TICKS_PER_WIN // 16)))
        bursts = [first, second]
        expect = {"frames": 2, "misses": 0, "new": 0, "resets": NO_RESETS, "presets": 2,
                  "stop_symbols": symbols, "budget": True}
        if case.startswith("weakerlos_"):
            expect.update(new=None, stop_symbols=0)
        tail = 256
    elif case.startswith("hdrtail"):
        # A fold that starts late in the preamble, with the header in its
        # second epoch. Zero header bits put their pulse in slot 0, as the
        # preamble does, so the second epoch adds signal to the same bin.
        link.ns = float(case.split("_")[1][2:])
        link.ppm = float(rng.uniform(-50, 50))
        left = HDRTAIL_LEFT[0] + int(rng.integers(0, HDRTAIL_LEFT[1] - HDRTAIL_LEFT[0] + 1))
        skip = code.PREAMBLE_SYMS - -(-(left + TAIL_LEAD) * 8 // FRAME_SLOTS)
        first = burst(0, payload(0, rng, symbols=400))
        first.sym_slots, first.pulse = first.sym_slots[skip:], first.pulse[skip:]
        bursts = [first]
        expect = {"frames": 0, "misses": None, "new": 0, "resets": NO_RESETS}
        lead = LEAD_FOLD
        tail = END_TAIL
    elif case.startswith("tail"):
        # A preamble that fills the first epoch and ends early in the second
        link.ppm = float(rng.uniform(-50, 50))
        windows = TAIL_LEAD + acq_ref.EPOCH_WINDOWS + int(rng.integers(0, TAIL_SECOND + 1))
        bursts = [burst(0, payload(0, rng, symbols=400), keep=-(-windows * 8 // FRAME_SLOTS))]
        expect = {"frames": 0, "misses": 0, "new": 0, "resets": NO_RESETS, "presets": 0}
        lead = LEAD_FOLD
        tail = END_TAIL
    elif case.startswith("floor_"):
        # A dim preamble, so that the second term can set the sync threshold
        link.ns = FLOOR_NS
        link.nb = int(case.split("_")[1][2:]) / 100
        link.ppm = float(rng.uniform(-50, 50))
        bursts = [burst(0, payload(0, rng, symbols=400))]
        expect = {"frames": None, "misses": None, "new": 0, "resets": NO_RESETS,
                  "presets_min": 1}
    elif case in ("long16", "long128"):
        mode = 0 if case == "long16" else 3
        link.ppm = float(rng.uniform(-50, 50))
        bursts = [burst(mode, payload(mode, rng, symbols=LONG_SYMBOLS))]
        tail = 256
    elif case == "stop":
        mode = 3
        link.ppm = float(rng.uniform(-50, 50))
        first = burst(3, payload(3, rng), count=4, keep=frame_symbols() + 1200)
        second = burst(0, payload(0, rng, symbols=400), gap=256)
        bursts = [first, second]
        expect = {"frames": 2, "misses": 0, "new": 1, "resets": NO_RESETS}
    elif case in ("srst", "reset", "enable"):
        lead = 0
        bursts = [burst(0, payload(0, rng, symbols=400))]
        pulse = {"srst": (300, 16, 0, 0, 0, 0), "reset": (0, 0, 300, 4, 0, 0),
                 "enable": (0, 0, 0, 0, 300, 40)}[case]
        expect = {"frames": None, "misses": None, "new": 0, "resets": pulse}
    elif case == "cut":
        # The first burst ends in its preamble after the preset, so the NCO
        # stops on loss of signal during the sync search.
        first = burst(0, payload(0, rng, symbols=400), keep=CUT_PREAMBLE)
        second = burst(0, payload(0, rng, symbols=400), gap=CUT_GAP * FRAME_SLOTS)
        bursts = [first, second]
        expect = {"frames": 1, "misses": 0, "new": 0, "resets": NO_RESETS, "stops": 1}
    elif case.startswith("accept"):
        link.ppm = float(rng.uniform(-50, 50))
        bursts = [burst(0, payload(0, rng, symbols=200))]
        tail = 200
    elif case.startswith("bgaccept"):
        bursts = [photon.Burst(sym_slots=np.full(1500, 20), pulse=np.full(1500, -1))]
        expect = {"frames": 0, "misses": None, "new": 0, "resets": NO_RESETS}
        tail = 0
    else:
        raise SystemExit(f"unknown case {case}")
    if case in LOCK_CASES:
        expect["lock"] = True
    return rng, bursts, link, lead, mode, count, tail, expect


def slip_lead(link, enable_cycle):
    """Lead that puts the preamble pulse just across the fold symbol edge.

    At +50 ppm the pulse moves earlier against the nominal fold, at -50 ppm
    later, so it starts 0.15 slot after or before the edge and slips across
    it during the fold.
    """
    fold_tick = (enable_cycle + 1) * TICKS_PER_WIN
    position = 0.15 if link.ppm > 0 else 19.85
    return fold_tick + int(round(position * 16)) + 40 * 320


def generate(case, seed):
    rng, bursts, link, lead, mode, count, tail, expect = build(case, seed)
    if lead == LEAD_FOLD:
        first_tick = (ENABLE_CYCLE + 1 - TAIL_LEAD) * TICKS_PER_WIN + float(rng.random()) * 16
        lead_slots = 0
    elif lead == LEAD_SLIP:
        first_tick = slip_lead(link, ENABLE_CYCLE)
        lead_slots = 0
    else:
        first_tick = 200 * TICKS_PER_WIN + lead * 16 + float(rng.random()) * 16
        lead_slots = lead + 100
    stream = photon.generate(bursts, link, rng, first_tick, tail_slots=tail, lead_slots=lead_slots)
    stream = photon.scatter_lanes(stream, rng)

    # Events with a wrong window number must be ignored
    stream.bad = np.zeros(stream.cycles.size, dtype=bool)
    if case == "winerr":
        stream.bad = rng.random(stream.cycles.size) < 0.2
    stream.count = count
    stream.stop_symbols = expect.pop("stop_symbols", 0)
    return stream, mode, expect, link


# -----------------------------------------------------------------------------
# Files for the testbench
# -----------------------------------------------------------------------------
def write_case(out, stream, mode, settings, rng, resets=NO_RESETS):
    os.makedirs(out, exist_ok=True)
    ncycles = stream.total_cycles + 64
    with open(os.path.join(out, "config.txt"), "w") as f:
        f.write(f"{ncycles} {ENABLE_CYCLE} {mode} {settings.det_min} {settings.det_bg_mul} "
                f"{settings.sync_floor} {settings.sync_bg_mul} {settings.sync_window} "
                f"{' '.join(str(r) for r in resets)} {stream.count} {stream.stop_symbols}\n")
    stamps = photon.timestamp(stream.ticks)
    stamps = np.where(stream.bad, stamps ^ (1 << 7), stamps)
    with open(os.path.join(out, "events.txt"), "w") as f:
        order = np.flatnonzero(np.diff(stream.cycles, prepend=-1) != 0)
        bounds = np.append(order, stream.cycles.size)
        for begin, end in zip(bounds[:-1], bounds[1:]):
            lane_ts = rng.integers(0, 1 << 20, FE_LANES)
            mask = 0
            for k in range(begin, end):
                lane = int(stream.lanes[k])
                mask |= 1 << lane
                lane_ts[lane] = stamps[k]
            fields = " ".join(f"{int(v):05x}" for v in lane_ts)
            f.write(f"{int(stream.cycles[begin]):x} {mask:02x} {fields}\n")
        f.write("ffffffff 00 " + " ".join(["00000"] * FE_LANES) + "\n")
    return ncycles


# -----------------------------------------------------------------------------
# Checks against the reference and the transmitted timing
# -----------------------------------------------------------------------------
def read_log(path):
    rows = []
    with open(path) as f:
        for line in f:
            parts = line.split()
            if parts:
                rows.append((parts[0], [int(x, 0) for x in parts[1:]]))
    return rows


class FieldLog:
    def __init__(self, rows):
        self.changes = [(v[0], v[1]) for k, v in rows if k == "field"]

    def value(self, cycle):
        current = FIELD_NONE
        for c, v in self.changes:
            if c > cycle:
                break
            current = v
        return current

    def first(self, after, values):
        for c, v in self.changes:
            if c > after and v in values:
                return c
        return None

    def first_none(self, first):
        if self.value(first) == FIELD_NONE:
            return first
        return self.first(first, (FIELD_NONE,))


class FlagLog:
    """Changes of a one-bit testbench signal, such as o_lock."""

    def __init__(self, rows, kind):
        self.changes = [(v[0], v[1]) for k, v in rows if k == kind]

    def value(self, cycle):
        current = 0
        for c, v in self.changes:
            if c > cycle:
                break
            current = v
        return current

    def first(self, after, value):
        for c, v in self.changes:
            if c > after and v == value:
                return c
        return None


def truth_position(stream, cycle):
    return float(photon.slot_phase(stream, [cycle])[0])


def check(stream, expect, settings, log_rows, ncycles, quiet=False):
    errors = []
    fields = FieldLog(log_rows)
    locks = FlagLog(log_rows, "lock")
    running = FlagLog(log_rows, "active")
    evs = [(k, v) for k, v in log_rows if k in ("preset", "frame", "found", "miss")]
    good = ~stream.bad
    events = acq_ref.Events(stream.cycles[good], stream.ticks[good] % TICKS_PER_WIN)
    fold_start = ENABLE_CYCLE + 1
    srst_at, srst_len, rst_at, rst_len, off_at, off_len = expect["resets"]
    if srst_len or rst_len or off_len:
        fold_start = max(srst_at + srst_len, rst_at + rst_len, off_at + off_len) + 1
    watch = False
    burst_signal = 0
    index = 0
    frames = misses = news = stops = 0
    report = []
    margins = {"payload": [], "preamble": []}

    def take():
        nonlocal index
        if index < len(evs):
            index += 1
            return evs[index - 1]
        return None

    def peek():
        return evs[index] if index < len(evs) else None

    while True:
        payload_end = None
        if watch:
            payload_end = fields.first_none(fold_start)
            payload_end = ncycles if payload_end is None else payload_end
        results = []
        pred = acq_ref.run_fold(events, fold_start, ncycles - 4, settings, log=results,
                                payload_end=payload_end, burst_signal=burst_signal)
        watch_margins(results, burst_signal, margins)
        got = take()
        if pred is None:
            if got is not None:
                errors.append(f"unexpected {got[0]} in cycle {got[1][0]}, the reference finds no preamble")
            break
        if got is None or got[0] != "preset":
            errors.append(f"expected a preset in window {pred.window}, got {got}")
            break
        cycle, rate, phase, new, thr = got[1]
        want = (pred.window, pred.rate, pred.phase, int(pred.new), pred.threshold)
        if tuple(got[1]) != want:
            errors.append(f"preset: got cycle {cycle} rate {rate:08x} phase {phase:08x} new {new} "
                          f"thr {thr}, expected cycle {want[0]} rate {want[1]:08x} "
                          f"phase {want[2]:08x} new {want[3]} thr {want[4]}")
            break
        news += new
        burst_signal = pred.burst_signal
        slot = truth_position(stream, cycle)
        burst = max([b for b in stream.burst_first if b <= slot + 40] or [stream.burst_first[0]])
        true_phase = (slot - burst) % FRAME_SLOTS
        diff = (phase / acq_ref.ONE_SLOT - true_phase + 10) % 20 - 10
        report.append(f"preset cycle {cycle} hyp {pred.hyp} bin {pred.bin} thr {thr} "
                      f"G {pred.burst_signal} "
                      f"phase error {diff:+.3f} slot, preamble symbol {(slot - burst) / 20:.0f}")
        if abs(diff) > PHASE_TOL and (slot - burst) / 20 < code.PREAMBLE_SYMS:
            errors.append(f"preset phase {phase / acq_ref.ONE_SLOT:.3f} against true {true_phase:.3f}")
        # The watch needs more of a dimmer preamble, so the budget holds for the search only
        if expect.get("budget") and not new and (slot - burst) / 20 > BUDGET_SYMBOLS:
            errors.append(f"preset in cycle {cycle} comes {(slot - burst) / 20:.0f} symbols into "
                          f"the preamble, after the {BUDGET_SYMBOLS} of the timing budget")

        # A stop of the NCO ends the sync and starts a new fold. A stop in
        # the cycle of the frame pulse still gives the pulse.
        stopped = running.first(cycle, 0)
        got = peek()
        if stopped is not None and (got is None or got[1][0] > stopped
                                    or (got[0] == "frame" and got[1][0] == stopped)):
            stops += 1
            report.append(f"NCO stopped in cycle {stopped} during the sync")
            fold_start = stopped + 1
            watch = False
            if got is None or got[0] != "frame" or got[1][0] != stopped:
                continue
        else:
            stopped = None
        got = take()
        if got is None:
            errors.append("no frame or miss after the preset")
            break
        if got[0] == "frame":
            frame_cycle = got[1][0]
            found = take()
            if found is None or found[0] != "found" or found[1][0] != frame_cycle:
                errors.append(f"o_sync_found not with the frame pulse in cycle {frame_cycle}")
                break
            frames += 1
            slot = truth_position(stream, frame_cycle)
            marks = [slot - (b + MARKER_31) for b in stream.burst_first]
            best = min(marks, key=abs)
            report.append(f"frame cycle {frame_cycle} at slot {best:.3f} of marker symbol 31")
            if not FRAME_LOW <= best <= FRAME_HIGH:
                errors.append(f"frame pulse in cycle {frame_cycle} lies at slot {best:.3f} "
                              f"of marker symbol 31, not in 10 to 19")
            if expect.get("lock"):
                errors += lock_errors(locks, frame_cycle)
            if stopped is not None:
                continue
            restart = fields.first(frame_cycle, (FIELD_PAYLOAD, FIELD_NONE))
            if restart is None:
                break
            watch = fields.value(restart) == FIELD_PAYLOAD
            fold_start = restart + 1
            # The descriptor of a window comes a cycle after the window
            if watch:
                first = stream.burst_first[marks.index(best)] + frame_symbols() * FRAME_SLOTS
                where = truth_position(stream, restart - 1) - first
                report.append(f"watch from cycle {fold_start}, first Payload window at slot "
                              f"{where:.3f} of payload symbol 0")
                if not -PHASE_TOL <= where < TICKS_PER_WIN / 16 + PHASE_TOL:
                    errors.append(f"first Payload window {restart - 1} lies at slot {where:.3f} "
                                  f"of payload symbol 0, not in the first 8")
        elif got[0] == "miss":
            misses += 1
            report.append(f"sync miss in cycle {got[1][0]}")
            fold_start = got[1][0] + 1
            watch = False
        else:
            errors.append(f"expected a frame or miss, got {got}")
            break

    if expect["frames"] is not None and frames != expect["frames"]:
        errors.append(f"{frames} frame pulses, expected {expect['frames']}")
    if expect["misses"] is not None and misses != expect["misses"]:
        errors.append(f"{misses} sync misses, expected {expect['misses']}")
    if expect["new"] is not None and news != expect["new"]:
        errors.append(f"{news} new-preamble reports, expected {expect['new']}")
    if expect.get("stops") is not None and stops != expect["stops"]:
        errors.append(f"{stops} NCO stops during the sync, expected {expect['stops']}")
    presets = sum(1 for k, _ in evs if k == "preset")
    if expect.get("presets") is not None and presets != expect["presets"]:
        errors.append(f"{presets} presets, expected {expect['presets']}")
    if presets < expect.get("presets_min", 0):
        errors.append(f"{presets} presets, expected at least {expect['presets_min']}")
    if expect["new"] is None:
        report.append(f"{news} new-preamble reports")
    for kind, values in margins.items():
        if values:
            report.append(f"watch margin {kind} {min(values):.3f}")
    if not quiet:
        for line in report:
            print(line)
    return errors


def lock_errors(locks, frame_cycle):
    """The frame pulse leaves the loop running, so o_lock does not fall with it."""
    if not locks.value(frame_cycle):
        return [f"o_lock is low at the frame pulse in cycle {frame_cycle}, so the case "
                f"cannot show that the pulse leaves the lock average alone"]
    fall = locks.first(frame_cycle, 0)
    if fall is not None and fall <= frame_cycle + LOCK_HOLD:
        return [f"o_lock falls in cycle {fall}, {fall - frame_cycle} cycles after the frame pulse"]
    return []


def watch_margins(results, burst_signal, margins):
    """How far each watch decision lies from its threshold, as a factor.

    A second epoch that the search passes is scored by the watch condition
    nearest to changing the outcome.
    """
    for result in results:
        if result.burst_mul != acq_ref.WATCH_SECOND or not result.search:
            continue
        signal = max(result.signal, 1)
        by_total = acq_ref.WATCH_TOTAL * signal / max(result.total, 1)
        by_burst = result.burst_mul * signal / max(burst_signal, 1)
        if result.detect:
            margins["preamble"].append(min(by_total, by_burst))
        elif not result.watch:
            margins["payload"].append(1.0 / max(min(by_total, by_burst), 1e-9))


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=("gen", "check"))
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    settings = acq_ref.Settings()
    stream, mode, expect, link = generate(args.case, args.seed)
    if args.command == "gen":
        rng = photon.named_rng(f"acq-lanes-{args.case}-{args.seed}")
        write_case(args.out, stream, mode, settings, rng, expect["resets"])
        return 0
    ncycles = stream.total_cycles + 64
    rows = read_log(os.path.join(args.out, "log.txt"))
    if not any(k == "end" for k, _ in rows):
        print(f"FAIL {args.case}: the simulation did not finish")
        return 1
    errors = check(stream, expect, settings, rows, ncycles)
    for e in errors:
        print("ERROR:", e)
    print(f"{'PASS' if not errors else 'FAIL'} {args.case} seed {args.seed} ({link.ppm:+.1f} ppm)")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
