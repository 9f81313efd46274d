#!/usr/bin/env python3
# =============================================================================
# acq_accept.py : acquisition acceptance over seeded bursts
# =============================================================================

import argparse
import math
import multiprocessing
import os
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

import numpy as np

import acq_case
import acq_ref

LOCK_TARGET  = 0.99
FALSE_LIMIT  = 1
WATCH_ORDERS = (16, 32, 64, 128)
WATCH_NS     = (1, 2, 4, 8, 12)
WATCH_NB     = ("05", "20")
HERE         = os.path.dirname(os.path.abspath(__file__))


# -----------------------------------------------------------------------------
# Reference runs
# -----------------------------------------------------------------------------
def marker_window(stream):
    """First window of the sync marker of the first burst."""
    slot = stream.burst_first[0] + acq_case.code.PREAMBLE_SYMS * acq_case.FRAME_SLOTS
    return acq_case.photon.slot_cycle(stream, slot)


def reference_burst(seed, settings):
    stream, _, _, link = acq_case.generate("accept", seed)
    events = acq_ref.Events(stream.cycles, stream.ticks % acq_case.TICKS_PER_WIN)
    limit = stream.total_cycles
    preset = acq_ref.run_fold(events, acq_case.ENABLE_CYCLE + 1, limit, settings)
    if preset is None or preset.window >= marker_window(stream):
        return False, link.ppm, "no preset within the preamble", None
    start = acq_case.truth_position(stream, preset.window) - stream.burst_first[0]
    rate_error = (preset.rate / acq_ref.NOMINAL_RATE - 1.0) * 1e6 - link.ppm
    counts = acq_ref.sync_counts(events, preset, settings, limit)
    best = max(acq_ref.marker_match(counts, s) for s in range(settings.sync_window))
    stats = (start / acq_case.FRAME_SLOTS, rate_error, best - preset.threshold, seed, best,
             preset.threshold)
    outcome = acq_ref.sync_open_loop(events, preset, settings, limit)
    if outcome[0] != "frame":
        return False, link.ppm, "sync missed", stats
    slot = acq_case.truth_position(stream, outcome[1])
    where = slot - (stream.burst_first[0] + acq_case.MARKER_31)
    ok = acq_case.FRAME_LOW <= where <= acq_case.FRAME_HIGH
    return ok, link.ppm, f"frame at slot {where:.2f} of marker symbol 31", stats


def reference_background(seed, settings):
    stream, _, _, _ = acq_case.generate("bgaccept", seed)
    events = acq_ref.Events(stream.cycles, stream.ticks % acq_case.TICKS_PER_WIN)
    limit = stream.total_cycles
    start = acq_case.ENABLE_CYCLE + 1
    syncs = 0
    while True:
        preset = acq_ref.run_fold(events, start, limit, settings)
        if preset is None:
            return syncs
        outcome = acq_ref.sync_open_loop(events, preset, settings, limit)
        if outcome[0] == "frame":
            syncs += 1
            return syncs
        start = preset.window + settings.sync_window * 5 // 2


# -----------------------------------------------------------------------------
# RTL runs
# -----------------------------------------------------------------------------
def simulator_errors(path):
    """Error lines of a simulator log, assertion failures included."""
    with open(path) as log:
        return [line.strip() for line in log if "%Error" in line]


def rtl_run(sim, out, case, seed, settings):
    stream, mode, expect, _ = acq_case.generate(case, seed)
    rng = acq_case.photon.named_rng(f"acq-lanes-{case}-{seed}")
    ncycles = acq_case.write_case(out, stream, mode, settings, rng)
    with open(os.path.join(out, "sim.log"), "w") as log:
        rc = subprocess.call([sim, f"+case={out}"], stdout=log, stderr=subprocess.STDOUT)
    rows = acq_case.read_log(os.path.join(out, "log.txt")) if rc == 0 else []
    if rc != 0 or not any(k == "end" for k, _ in rows):
        return False, 0, ["simulation failed"] + simulator_errors(os.path.join(out, "sim.log"))
    errors = acq_case.check(stream, expect, settings, rows, ncycles, quiet=True)
    frames = sum(1 for k, _ in rows if k == "frame")
    return not errors, frames, errors


# -----------------------------------------------------------------------------
# Watch set: long payloads and new preambles at every order and level
# -----------------------------------------------------------------------------
def watch_cases():
    for kind in ("pay", "trunc"):
        for nb in WATCH_NB:
            for ns in WATCH_NS:
                for m in WATCH_ORDERS:
                    yield f"{kind}_m{m}_ns{ns}_nb{nb}"


def watch_run(sim, out, case):
    """Generate, simulate and check one case; returns (passed, margins, lines)."""
    case_dir = os.path.join(out, case)
    script = os.path.join(HERE, "acq_case.py")
    steps = ([sys.executable, script, "gen", "--case", case, "--out", case_dir],
             [sim, f"+case={case_dir}"],
             [sys.executable, script, "check", "--case", case, "--out", case_dir])
    lines = []
    for step in steps:
        run = subprocess.run(step, capture_output=True, text=True)
        lines = run.stdout.splitlines() + run.stderr.splitlines()
        if step[0] == sim:
            with open(os.path.join(case_dir, "sim.log"), "w") as log:
                log.write(run.stdout + run.stderr)
        if run.returncode != 0:
            break
    margins = {}
    for line in lines:
        parts = line.split()
        if parts[:2] == ["watch", "margin"]:
            margins[parts[2]] = float(parts[3])
        if parts[1:] == ["new-preamble", "reports"]:
            margins["reports"] = int(parts[0])
    if run.returncode != 0:
        lines.append(f"FAIL {case}: {os.path.basename(step[0])} returned {run.returncode}")
        return False, margins, lines
    return any(line.startswith("PASS") for line in lines), margins, lines


def reference_watch(case):
    """Watch margin and sync figures of one case on the reference alone.

    The watch starts at the first payload symbol of the first burst and runs
    to the end of the sent stream, with G from the reference preset. Returns
    the margin, Y, the background expected over the marker (7·B/1024) and
    the best marker match of the first preset.
    """
    settings = acq_ref.Settings()
    stream, _, _, _ = acq_case.generate(case, 1)
    events = acq_ref.Events(stream.cycles, stream.ticks % acq_case.TICKS_PER_WIN)
    limit = stream.total_cycles
    log = []
    preset = acq_ref.run_fold(events, acq_case.ENABLE_CYCLE + 1, limit, settings, log=log)
    if preset is None:
        return None, None
    counts = acq_ref.sync_counts(events, preset, settings, limit)
    best = max(acq_ref.marker_match(counts, s) for s in range(settings.sync_window))
    sync = (preset.threshold, acq_ref.MARKER_BG * log[-1].background / 1024, best)
    payload_slot = stream.burst_first[0] + acq_case.frame_symbols() * acq_case.FRAME_SLOTS
    start = acq_case.photon.slot_cycle(stream, payload_slot) + 1
    results = []
    acq_ref.run_fold(events, start, limit, settings, log=results, payload_end=limit,
                     burst_signal=preset.burst_signal)
    worst = None
    for result in results:
        if not result.burst_mul:
            continue
        signal = max(result.signal, 1)
        factor = min(acq_ref.WATCH_TOTAL * signal / max(result.total, 1),
                     result.burst_mul * signal / max(preset.burst_signal, 1))
        if case.startswith("pay_"):
            value = 1.0 / max(factor, 1e-9)
        elif result.detect and result.burst_mul == acq_ref.WATCH_SECOND:
            value = factor
        else:
            continue
        worst = value if worst is None else min(worst, value)
    return worst, sync


def reference_watch_set(jobs):
    print("watch set on the reference: level, least payload margin, least preamble margin")
    cases = list(watch_cases())
    with multiprocessing.Pool(jobs) as pool:
        results = dict(zip(cases, pool.map(reference_watch, cases)))
    margins = {case: result[0] for case, result in results.items()}
    for nb in WATCH_NB:
        for ns in WATCH_NS:
            found = {}
            for kind in ("pay", "trunc"):
                values = [margins[f"{kind}_m{m}_ns{ns}_nb{nb}"] for m in WATCH_ORDERS]
                known = [v for v in values if v is not None]
                found[kind] = f"{min(known):.2f}" if known else "none"
            print(f"  ns {ns:2d} nb 0.{nb}: payload {found['pay']:>6s}  "
                  f"preamble {found['trunc']:>6s}")

    # sync threshold against the marker, means over the cases of a level
    print("watch set on the reference: level, mean Y, background over marker, full marker match")
    for nb in WATCH_NB:
        for ns in WATCH_NS:
            sync = [results[f"{kind}_m{m}_ns{ns}_nb{nb}"][1] for kind in ("pay", "trunc")
                    for m in WATCH_ORDERS]
            sync = np.array([row for row in sync if row is not None], dtype=float)
            if sync.size == 0:
                print(f"  ns {ns:2d} nb 0.{nb}: no preset")
                continue
            print(f"  ns {ns:2d} nb 0.{nb}: Y {sync[:, 0].mean():6.2f}  background "
                  f"{sync[:, 1].mean():5.2f}  marker {sync[:, 2].mean():6.1f}  ({len(sync)} cases)")


def watch_set(sim, out, jobs):
    cases = list(watch_cases())
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda c: (c, watch_run(sim, out, c)), cases))
    levels = {}
    failed = 0
    watched = 0
    for case, (ok, margins, lines) in results:
        watched += int(margins.pop("reports", 0) == 1 and ok)
        kind, _, ns, nb = case.split("_")
        level = levels.setdefault((int(ns[2:]), nb[2:]), {"payload": [], "preamble": [], "fail": []})
        for key, value in margins.items():
            level[key].append(value)
        if not ok:
            failed += 1
            level["fail"].append(case)
            for line in lines:
                if line.startswith(("ERROR", "FAIL")) or "%Error" in line:
                    print(f"  {case}: {line}")
    print("watch set: level, least payload margin, least preamble margin, failed cases")
    for (ns, nb), level in sorted(levels.items(), key=lambda x: (x[0][1], x[0][0])):
        pay = f"{min(level['payload']):.2f}" if level["payload"] else "none"
        pre = f"{min(level['preamble']):.2f}" if level["preamble"] else "none"
        print(f"  ns {ns:2d} nb 0.{nb}: payload {pay:>6s}  preamble {pre:>6s}  "
              f"failed {' '.join(level['fail']) or '-'}")
    print(f"watch set: {len(results) - failed} of {len(results)} cases passed, "
          f"{watched} new bursts found by the watch")
    return failed == 0


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--bursts", type=int, default=200)
    parser.add_argument("--background", type=int, default=200)
    parser.add_argument("--rtl", type=int, default=0)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--watch-set", action="store_true")
    args = parser.parse_args()
    settings = acq_ref.Settings()
    os.makedirs(args.out, exist_ok=True)
    failed = False

    # Reference
    locked = 0
    misses = []
    stats = []
    for seed in range(1, args.bursts + 1):
        ok, ppm, note, stat = reference_burst(seed, settings)
        locked += ok
        if stat is not None:
            stats.append(stat)
        if not ok:
            misses.append(f"seed {seed} ({ppm:+.1f} ppm): {note}")
    false_syncs = sum(reference_background(seed, settings)
                      for seed in range(1, args.background + 1))
    need = math.ceil(LOCK_TARGET * args.bursts)
    print(f"reference: {locked} of {args.bursts} bursts frame-locked within the preamble "
          f"(target {need})")
    print(f"reference: {false_syncs} false syncs in {args.background} background-only bursts "
          f"(target at most {FALSE_LIMIT})")
    for line in misses:
        print("  missed", line)
    if stats:
        symbols = np.array([x[0] for x in stats])
        errors = np.abs([x[1] for x in stats])
        print(f"reference: preset at preamble symbol {symbols.min():.0f} to {symbols.max():.0f}, "
              f"rate error median {np.median(errors):.1f} ppm, largest {errors.max():.1f} ppm")
        least = min(stats, key=lambda x: (x[2], x[3]))
        print(f"reference: least margin of the best marker match over Y {least[2]}, "
              f"{least[4]} against {least[5]} (seed {least[3]})")
    failed |= locked < need or false_syncs > FALSE_LIMIT

    # RTL
    if args.rtl:
        count = args.rtl
        jobs = [("accept", s) for s in range(1, min(count, args.bursts) + 1)]
        jobs += [("bgaccept", s) for s in range(1, min(count, args.background) + 1)]

        def one(job):
            case, seed = job
            out = os.path.join(args.out, f"{case}{seed}")
            return job, rtl_run(args.sim, out, case, seed, settings)

        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            results = list(pool.map(one, jobs))
        rtl_locked = 0
        rtl_false = 0
        mismatches = 0
        n_bursts = sum(1 for (c, _), _ in results if c == "accept")
        n_bg = len(results) - n_bursts
        for (case, seed), (ok, frames, errors) in results:
            if case == "accept":
                rtl_locked += int(ok and frames == 1)
            else:
                rtl_false += frames
            if errors and not (case == "accept" and frames == 0):
                mismatches += 1
            for e in errors:
                print(f"  rtl {case} seed {seed}: {e}")
        need_rtl = math.ceil(LOCK_TARGET * n_bursts)
        print(f"rtl: {rtl_locked} of {n_bursts} bursts frame-locked within the preamble "
              f"(target {need_rtl})")
        print(f"rtl: {rtl_false} false syncs in {n_bg} background-only bursts "
              f"(target at most {FALSE_LIMIT})")
        failed |= rtl_locked < need_rtl or rtl_false > FALSE_LIMIT or mismatches > 0

    if args.watch_set:
        reference_watch_set(args.jobs)
        failed |= not watch_set(args.sim, os.path.join(args.out, "watch"), args.jobs)

    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
