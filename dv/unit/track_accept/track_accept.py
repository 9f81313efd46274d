#!/usr/bin/env python3
# =============================================================================
# track_accept.py : slot-phase error of the tracking loop against the truth
# =============================================================================

import argparse
import os
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from cpd_model import code, photon  # noqa: E402

FE_LANES      = 8
TICKS_PER_WIN = 128
ONE_SLOT      = 1 << 24
SLOT_RATE     = photon.CLOCK_HZ * photon.SLOTS_PER_CYCLE
RATE_NOMINAL  = 8 * ONE_SLOT
FIELD_SYNC    = 2
FIELD_HEADER  = 3
FIELD_PAYLOAD = 5
RMS_TARGET    = 0.03
LOOP_SYMS     = 2000
SWITCH_SYMS   = 1500
LOOP_KP       = 9
LOOP_KI       = 11
TRACK_KP      = 9
TRACK_KI      = 11
FIELD_NONE    = 0
LOCK_THR      = 0x200
LOCK_START    = 8191
LOCKED_MAX    = 65535
CORR_LIMIT    = 1 << 20
FREQ_LIMIT    = 1 << 22
FREQ_FRACTION = 8
LOOP_DELAY    = 4
TSUM_W        = 10
COUNT_MAX     = 15

#               offset  kp_wide  ki_wide
GEAR_STAGES = {
    "forced":  (2,      5,       5),
    "preset":  (2,      6,       5),
    "payload": (2,      5,       6),
}


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
@dataclass
class Case:
    m_code:      int
    forced:      bool
    ppm:         float
    drift_ppm_s: float
    rate_err:    float
    symbols:     int
    stress:      bool = False
    track_kp:    int = TRACK_KP
    track_ki:    int = TRACK_KI


# Acceptance runs at ns = 2 and nb = 0.05. The loop schedules its own gains,
# so the host writes the reset shifts again once locked, as a driver that
# sets its tracking gains would. The forced cases program the rate with an
# error, which the loop must take up. The stress cases use a drift thousands
# of times the 1 ppm/s of the requirement, to show that the loop follows.
# The wide cases never write the shifts.
CASES = {
    "ft16":        Case(0, True, 30.0, 1.0, 8.0, 8000),
    "ft128":       Case(3, True, -40.0, 1.0, -8.0, 4000),
    "acq16":       Case(0, False, 45.0, 1.0, 0.0, 8000),
    "acq128":      Case(3, False, -45.0, 1.0, 0.0, 4000),
    "stress16":    Case(0, True, -20.0, 1.0e4, 0.0, 8000, True),
    "stress128":   Case(3, False, 20.0, 2.0e3, 0.0, 4000, True),
    "wide16":      Case(0, True, 30.0, 1.0, 8.0, 8000, False, LOOP_KP, LOOP_KI),
    "wide128":     Case(3, True, -40.0, 1.0, -8.0, 4000, False, LOOP_KP, LOOP_KI),
    "short16":     Case(0, True, 30.0, 1.0, 8.0, 4000),
    "short128":    Case(3, True, -40.0, 1.0, -8.0, 3000),
    "shortacq16":  Case(0, False, -45.0, 1.0, 0.0, 4000),
    "shortacq128": Case(3, False, 45.0, 1.0, 0.0, 3000),
}
ACCEPTANCE = ["ft16", "ft128", "acq16", "acq128", "stress16", "stress128", "wide16", "wide128",
              "short16", "short128", "shortacq16", "shortacq128"]
SUBSET     = ["short16", "shortacq16"]


def build(name, seed):
    case = CASES[name]
    rng = photon.named_rng(f"track-{name}-{seed}")
    link = photon.Link(ns=2.0, nb=0.05, ppm=case.ppm, drift_ppm_s=case.drift_ppm_s)
    values = rng.integers(0, code.m_of(case.m_code), case.symbols)
    pulses, lengths = code.burst_symbols(case.m_code, 2, [values], count=1)
    burst = photon.Burst(sym_slots=lengths, pulse=pulses)
    lead = int(rng.integers(2000, 6000))
    first_tick = 64 * TICKS_PER_WIN + lead * 16 + float(rng.random()) * 16
    stream = photon.generate([burst], link, rng, first_tick, tail_slots=4000, lead_slots=lead)
    stream = photon.scatter_lanes(stream, rng)
    return case, link, burst, stream, rng


def symbol_starts(stream, burst):
    first = stream.burst_first[0]
    return first + np.concatenate(([0], np.cumsum(burst.sym_slots)))


def forced_words(case, link, stream):
    """Rate, phase and start window that place header symbol 0 as sent."""
    header = stream.burst_first[0] + (code.PREAMBLE_SYMS + code.SYNC_SYMS) * code.FRAME_SLOTS
    start = int(stream.slot_starts[header] // TICKS_PER_WIN) - 1
    phase = float(photon.slot_phase(stream, [start])[0]) - header + code.FRAME_SLOTS
    epsilon = (link.ppm + link.drift_ppm_s * header / SLOT_RATE + case.rate_err) * 1e-6
    rate = int(round(RATE_NOMINAL * (1.0 + epsilon)))
    return rate, int(round(phase * ONE_SLOT)), start


# -----------------------------------------------------------------------------
# Testbench files
# -----------------------------------------------------------------------------
def write_case(out, case, link, stream, rng):
    os.makedirs(out, exist_ok=True)
    ncycles = stream.total_cycles + 64
    rate, phase, start = forced_words(case, link, stream) if case.forced else (0, 0, 0)
    with open(os.path.join(out, "config.txt"), "w") as f:
        f.write(f"{ncycles} {int(case.forced)} {case.m_code} {LOOP_KP} {LOOP_KI} "
                f"{case.track_kp} {case.track_ki} {SWITCH_SYMS} "
                f"{rate:08x} {phase:08x} {start:08x}\n")
    stamps = photon.timestamp(stream.ticks)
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
    return (rate, phase, start) if case.forced else None


def read_log(path):
    symbols = []
    marks = {}
    for line in open(path):
        parts = line.split()
        if not parts:
            continue
        if parts[0] == "sym":
            symbols.append([int(x) for x in parts[1:]])
        else:
            marks.setdefault(parts[0], []).append([int(x) for x in parts[1:]])
    return np.array(symbols, dtype=np.int64).reshape(-1, 4), marks


# -----------------------------------------------------------------------------
# Phase error against the generator's slot clock
# -----------------------------------------------------------------------------
def measure(name, case, stream, burst, forced, log, marks):
    """Returns (report line, errors, rms), or (report line, errors) for a run without one."""
    errors = []
    starts = symbol_starts(stream, burst)
    if "frame" not in marks:
        return f"{name}: no frame start", ["no frame start"]
    windows, pos, fields, locks = log[:, 0], log[:, 1], log[:, 2], log[:, 3]

    # The forced start loads exactly P in window S
    if forced is not None:
        rate, phase, start = forced
        first = np.flatnonzero(windows == start)
        if first.size == 0 or pos[first[0]] != phase:
            errors.append(f"window {start} does not hold the forced phase {phase:08x}")

    phi = pos / ONE_SLOT
    truth = photon.slot_phase(stream, windows)
    sym_start = np.rint(truth - phi).astype(np.int64)
    error = phi - (truth - sym_start)

    # Samples of the burst's own symbols, the Sync symbols after a preset included
    frame_cycle = marks["frame"][0][0]
    framed = (fields >= FIELD_SYNC) & (windows >= frame_cycle)
    in_burst = (fields >= FIELD_SYNC) & (sym_start >= starts[0]) & (sym_start < starts[-1])
    inside = framed & (sym_start < starts[-1])

    # Measured span, from the first symbol of the burst with o_lock set to its end
    locked = np.flatnonzero(in_burst & (locks == 1))
    if locked.size == 0:
        return f"{name}: never locked", errors + ["o_lock never set in the burst"]
    measured = in_burst & (np.arange(windows.size) >= locked[0])
    span = np.flatnonzero(measured)

    slips = (inside | measured) & ~np.isin(sym_start, starts)
    if np.any(slips):
        errors.append(f"{int(np.count_nonzero(slips))} symbols off the sent symbol grid")

    # Symbols from the frame start to the first one measured, negative when
    # o_lock came first
    framed_rows = np.flatnonzero(framed)
    if framed_rows.size == 0:
        return f"{name}: no framed symbol", errors + ["no framed symbol"]
    lock_offset = int(np.count_nonzero(in_burst[framed_rows[0]:span[0]]))
    if span[0] < framed_rows[0]:
        lock_offset = -int(np.count_nonzero(in_burst[span[0]:framed_rows[0]]))
    falls = int(np.count_nonzero(np.diff(locks[span]) < 0))

    payload = span[fields[span] == FIELD_PAYLOAD]
    rms = float(np.sqrt(np.mean(error[span] ** 2)))
    mean = float(np.mean(error[span]))
    peak = float(np.max(np.abs(error[span])))
    lock_share = float(np.mean(locks[span]))
    drift_note = " (stress case)" if case.stress else ""
    report = (f"{name}: M={code.m_of(case.m_code)} {'forced' if case.forced else 'acquisition'} "
              f"{case.ppm:+.1f} ppm drift {case.drift_ppm_s:g} ppm/s{drift_note}, "
              f"gains {case.track_kp}/{case.track_ki}, "
              f"{span.size} symbols measured ({payload.size} payload) from o_lock at symbol "
              f"{lock_offset:+d} of the frame, rms {rms:.4f} slot, mean {mean:+.4f}, "
              f"peak {peak:.3f}, o_lock {100 * lock_share:.1f}% with {falls} falls")
    # The stress drifts lie outside the target, so their error is only reported
    if rms > RMS_TARGET and not case.stress:
        errors.append(f"rms {rms:.4f} slot above {RMS_TARGET}")
    return report, errors, rms


# -----------------------------------------------------------------------------
# Loop recomputed from the slots and the events
# -----------------------------------------------------------------------------
def read_trace(path):
    """Windows (cycle, position), slots (count, sum, last, field) and loads (cycle, rate)."""
    text = {"win": [], "load": [], "slots": []}
    for line in open(path):
        kind, _, rest = line.partition(" ")
        if kind not in text:
            raise ValueError(f"unparsed trace line: {line.strip()}")
        if kind == "slots":
            rest = rest.split(" ", 1)[1]
        text[kind].append(rest)

    def table(lines, width):
        values = " ".join(lines).replace(":", " ").split()
        return np.array(values, dtype=np.int64).reshape(-1, width)

    slots = table(text["slots"], 4)
    slots[:, 1] -= (slots[:, 1] >> (TSUM_W - 1)) << TSUM_W
    return table(text["win"], 2).tolist(), slots, table(text["load"], 2).tolist()


def clamp(value, low, high):
    return max(low, min(high, value))


def trace_symbols(slots):
    """Fields and data slots (count, timing sum) of the symbols in order."""
    ends = np.flatnonzero(slots[:, 2]) + 1
    symbols = []
    for group in np.split(slots[:ends[-1]], ends[:-1]) if ends.size else []:
        if group[-1, 3] != FIELD_NONE:
            symbols.append((int(group[-1, 3]), group[:, :2]))
    return symbols


def loop_error(field, data):
    """Error e and pulse sum s of one symbol."""
    counts, sums = data[:, 0], data[:, 1]
    pulse = int(np.argmax(counts))
    if np.count_nonzero(counts == counts[pulse]) > 1:
        return 0, 0
    if pulse in (0, counts.size - 1):
        return int(sums[pulse]) * (4 if field == FIELD_SYNC else 1), int(sums[pulse])
    return int(sums[pulse]) + 128 * int(counts[pulse + 1] - counts[pulse - 1]), int(sums[pulse])


def loop_updates(case, symbols):
    """Correction c and frequency term I of every symbol that updates the loop."""
    stage = "forced" if case.forced else "preset"
    integral, average, locked = 0, LOCK_START, 0
    updates = {}
    for number, (field, data) in enumerate(symbols):
        if field not in (FIELD_SYNC, FIELD_HEADER, FIELD_PAYLOAD):
            continue
        shift = case.m_code if field == FIELD_PAYLOAD else 0
        if field == FIELD_HEADER and stage == "preset":
            stage, locked = "forced", 0
        if shift and stage != "payload":
            stage, locked = "payload", 0
        offset, kp_wide, ki_wide = GEAR_STAGES[stage]
        k = max(locked.bit_length() - 1, 0) - offset
        kp = min(LOOP_KP, max(kp_wide, k))
        ki = min(LOOP_KI + shift, max(ki_wide, 2 * k - 7 + shift))

        error, pulse_sum = loop_error(field, data)
        correction = clamp((error << 16) >> kp, -CORR_LIMIT, CORR_LIMIT)
        integral = clamp(integral - ((error << 14) >> ki), -FREQ_LIMIT, FREQ_LIMIT)
        updates[number] = (correction, integral)

        average = average + abs(pulse_sum) - (average >> 4)
        if average <= LOCK_THR:
            locked = min(locked + 1, LOCKED_MAX)
    return updates


def check_loop(case, stream, forced, trace):
    """Errors of the first frame's NCO positions and slot sums, from the trace."""
    windows, slots, loads = trace
    if case.track_kp != LOOP_KP or case.track_ki != LOOP_KI:
        return ["loop check needs one set of shifts for the whole run"]
    if not windows or (forced is None and not loads):
        return ["loop check: no NCO load in the trace"]

    # First frame, up to the NCO stop or the next load
    frame = windows[:1]
    for window in windows[1:]:
        if window[0] != frame[-1][0] + 1 or (len(loads) > 1 and window[0] >= loads[1][0]):
            break
        frame.append(window)
    rate = forced[0] if forced is not None else loads[0][1]
    symbols = trace_symbols(slots)
    if not symbols:
        return ["loop check: no symbol in the trace"]

    lengths = [data.shape[0] + data.shape[0] // 4 for _, data in symbols]

    def length(number):
        return code.FRAME_SLOTS if number < 0 else lengths[min(number, len(lengths) - 1)]

    # NCO update of every window
    errors = []
    updates = loop_updates(case, symbols)
    number, integral = -1, 0
    window_symbol = {}
    for (cycle, position), (_, next_position) in zip(frame, frame[1:]):
        window_symbol[cycle] = (number, position)
        correction = 0
        if number - LOOP_DELAY in updates:
            correction, integral = updates.pop(number - LOOP_DELAY)
        step = position + rate + (integral >> FREQ_FRACTION) - correction
        wrap = step >= length(number) * ONE_SLOT
        if wrap:
            step -= length(number) * ONE_SLOT
        if step != next_position:
            errors.append(f"window {cycle + 1} holds NCO position {next_position:08x}, "
                          f"the loop equations give {step:08x}")
            return errors
        if wrap:
            number += 1
    if number < LOOP_SYMS:
        errors.append(f"loop check covers only {number} symbols of the frame")
        return errors

    # Slot sums from the events of the frame's windows
    counts, sums = {}, {}
    for cycle, tick in zip(stream.cycles.tolist(), (stream.ticks % TICKS_PER_WIN).tolist()):
        if cycle not in window_symbol:
            continue
        owner, position = window_symbol[cycle]
        position += tick * (ONE_SLOT >> 4) + (ONE_SLOT >> 5)
        slot = position // ONE_SLOT
        timing = 2 * ((position % ONE_SLOT) >> 19) - 31
        if slot >= length(owner):
            slot -= length(owner)
            owner += 1
        if owner < 0:
            continue
        count = counts.setdefault(owner, np.zeros(length(owner), dtype=np.int64))
        total = sums.setdefault(owner, np.zeros(length(owner), dtype=np.int64))
        count[slot] = min(COUNT_MAX, count[slot] + 1)
        total[slot] += timing
    for owner in range(min(number - 1, len(symbols))):
        data = symbols[owner][1]
        size = data.shape[0]
        count = counts.get(owner, np.zeros(size, dtype=np.int64))[:size]
        total = sums.get(owner, np.zeros(size, dtype=np.int64))[:size]
        if not (np.array_equal(data[:, 0], count) and np.array_equal(data[:, 1], total)):
            errors.append(f"symbol {owner} of the frame has other slot sums than its events give")
            return errors
    return errors


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def run_one(name, sim, out, seed):
    case, link, burst, stream, rng = build(name, seed)
    folder = os.path.join(out, f"{name}-{seed}")
    forced = write_case(folder, case, link, stream, rng)
    result = subprocess.run([sim, f"+case={folder}", "+trace"], capture_output=True, text=True)
    if result.returncode != 0:
        return (f"{name}: simulation failed", [result.stdout[-2000:] + result.stderr[-2000:]],
                float("inf"))
    log, marks = read_log(os.path.join(folder, "log.txt"))
    outcome = measure(name, case, stream, burst, forced, log, marks)

    # The trace is large, so it is kept only when the loop check fails
    trace_path = os.path.join(folder, "trace.txt")
    loop_errors = check_loop(case, stream, forced, read_trace(trace_path))
    if not loop_errors:
        os.remove(trace_path)
    if len(outcome) == 2:
        return outcome[0], outcome[1] + loop_errors, float("inf")
    return outcome[0], outcome[1] + loop_errors, outcome[2]


def summary(title, names, runs, results):
    """Mean, worst seed and misses of each case."""
    print(title)
    print(f"  {'Case':12s} {'Seeds':>5s} {'Mean':>7s} {'Worst':>7s} {'Seed':>5s} {'Above':>5s}")
    for name in names:
        rows = [(result[2], seed) for (case, seed), result in zip(runs, results) if case == name]
        values = [rms for rms, _ in rows]
        worst, seed = max(rows)
        above = sum(rms > RMS_TARGET for rms in values)
        print(f"  {name:12s} {len(rows):5d} {np.mean(values):7.4f} {worst:7.4f} {seed:5d} {above:5d}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--cases", nargs="+", default=ACCEPTANCE)
    parser.add_argument("--subset", action="store_true")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--seeds", type=int, default=1, help="seeds from --seed on")
    parser.add_argument("--more-cases", nargs="*", default=[], help="cases run at --more-seeds")
    parser.add_argument("--more-seeds", type=int, default=0, help="seeds from --seed on")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()

    names = SUBSET if args.subset else args.cases
    names = names + [name for name in args.more_cases if name not in names]
    runs = []
    for name in names:
        count = max(args.seeds, args.more_seeds) if name in args.more_cases else args.seeds
        runs += [(name, seed) for seed in range(args.seed, args.seed + count)]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda run: run_one(run[0], args.sim, args.out, run[1]), runs))

    failed = 0
    for (name, seed), (report, errors, rms) in zip(runs, results):
        print(f"seed {seed} {report}")
        for error in errors:
            print(f"  ERROR: {error}")
        failed += bool(errors)
    if len(runs) > len(names):
        target = [name for name in names if not CASES[name].stress]
        stress = [name for name in names if CASES[name].stress]
        if target:
            summary(f"Target runs at 1 ppm/s, rms in slots against {RMS_TARGET}:", target, runs,
                    results)
        if stress:
            summary("Stress runs outside the target's drift, rms in slots:", stress, runs, results)
    print(f"{len(runs) - failed} of {len(runs)} runs passed (no slip, loop check, and "
          f"{RMS_TARGET} slot rms at most in the target runs)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
