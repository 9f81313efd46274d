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
LOCK_SKIP     = 2000
SWITCH_SYMS   = 1500
LOOP_KP       = 9
LOOP_KI       = 11
TRACK_KP      = 9
TRACK_KI      = 11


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
    "ft16":       Case(0, True, 30.0, 1.0, 8.0, 8000),
    "ft128":      Case(3, True, -40.0, 1.0, -8.0, 4000),
    "acq16":      Case(0, False, 45.0, 1.0, 0.0, 8000),
    "acq128":     Case(3, False, -45.0, 1.0, 0.0, 4000),
    "stress16":   Case(0, True, -20.0, 1.0e4, 0.0, 8000, True),
    "stress128":  Case(3, False, 20.0, 2.0e3, 0.0, 4000, True),
    "wide16":     Case(0, True, 30.0, 1.0, 8.0, 8000, False, LOOP_KP, LOOP_KI),
    "wide128":    Case(3, True, -40.0, 1.0, -8.0, 4000, False, LOOP_KP, LOOP_KI),
    "short16":    Case(0, True, 30.0, 1.0, 8.0, 4000),
    "short128":   Case(3, True, -40.0, 1.0, -8.0, 3000),
    "shortacq16": Case(0, False, -45.0, 1.0, 0.0, 4000),
}
ACCEPTANCE = ["ft16", "ft128", "acq16", "acq128", "stress16", "stress128", "wide16", "wide128",
              "short16", "short128", "shortacq16"]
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
    """Returns (report line, errors)."""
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

    # Samples of the burst's own symbols after the frame start
    frame_cycle = marks["frame"][0][0]
    framed = (fields >= FIELD_SYNC) & (windows >= frame_cycle)
    inside = framed & (sym_start < starts[-1])
    slips = inside & ~np.isin(sym_start, starts)
    if np.any(slips):
        errors.append(f"{int(np.count_nonzero(slips))} symbols off the sent symbol grid")

    # Lock: the tracking gains are in, LOCK_SKIP symbols have passed since the
    # frame start, and o_lock is set
    if "switch" not in marks:
        return f"{name}: never locked", errors + ["never locked"]
    first = np.flatnonzero(inside & (fields >= FIELD_HEADER))
    if first.size <= LOCK_SKIP:
        return f"{name}: burst too short", errors + ["burst too short"]
    after = first[LOCK_SKIP:]
    after = after[windows[after] >= marks["switch"][0][0]]
    locked = after[locks[after] == 1]
    if locked.size == 0:
        return f"{name}: never locked", errors + ["never locked"]
    span = after[after >= locked[0]]

    # Symbols from the first o_lock of the frame to the first one measured
    lock_first = np.flatnonzero(framed & (locks == 1))
    since_lock = int(np.count_nonzero(framed & (np.arange(windows.size) >= lock_first[0])
                                      & (np.arange(windows.size) < span[0])))
    payload = span[fields[span] == FIELD_PAYLOAD]
    rms = float(np.sqrt(np.mean(error[span] ** 2)))
    mean = float(np.mean(error[span]))
    peak = float(np.max(np.abs(error[span])))
    lock_share = float(np.mean(locks[span]))
    drift_note = " (stress case)" if case.stress else ""
    report = (f"{name}: M={code.m_of(case.m_code)} {'forced' if case.forced else 'acquisition'} "
              f"{case.ppm:+.1f} ppm drift {case.drift_ppm_s:g} ppm/s{drift_note}, "
              f"gains {case.track_kp}/{case.track_ki}, "
              f"{span.size} symbols measured ({payload.size} payload) from {since_lock} "
              f"after lock, rms {rms:.4f} slot, "
              f"mean {mean:+.4f}, peak {peak:.3f}, o_lock {100 * lock_share:.1f}%")
    if rms > RMS_TARGET:
        errors.append(f"rms {rms:.4f} slot above {RMS_TARGET}")
    return report, errors, rms


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def run_one(name, sim, out, seed):
    case, link, burst, stream, rng = build(name, seed)
    folder = os.path.join(out, f"{name}-{seed}")
    forced = write_case(folder, case, link, stream, rng)
    result = subprocess.run([sim, f"+case={folder}"], capture_output=True, text=True)
    if result.returncode != 0:
        return (f"{name}: simulation failed", [result.stdout[-2000:] + result.stderr[-2000:]],
                float("inf"))
    log, marks = read_log(os.path.join(folder, "log.txt"))
    outcome = measure(name, case, stream, burst, forced, log, marks)
    if len(outcome) == 2:
        return outcome[0], outcome[1], float("inf")
    return outcome


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--cases", nargs="+", default=ACCEPTANCE)
    parser.add_argument("--subset", action="store_true")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--seeds", type=int, default=1, help="seeds from --seed on")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()

    names = SUBSET if args.subset else args.cases
    seeds = list(range(args.seed, args.seed + args.seeds))
    runs = [(name, seed) for name in names for seed in seeds]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda run: run_one(run[0], args.sim, args.out, run[1]), runs))

    failed = 0
    worst = {}
    for (name, seed), (report, errors, rms) in zip(runs, results):
        print(f"seed {seed} {report}")
        for error in errors:
            print(f"  ERROR: {error}")
        failed += bool(errors)
        if name not in worst or rms > worst[name][0]:
            worst[name] = (rms, seed)
    if len(seeds) > 1:
        print(f"Worst seed of {len(seeds)} per case (seeds {seeds[0]} to {seeds[-1]}):")
        for name in names:
            rms, seed = worst[name]
            print(f"  {name:11s} rms {rms:.4f} slot at seed {seed}")
    print(f"{len(runs) - failed} of {len(runs)} runs within {RMS_TARGET} slot rms")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
