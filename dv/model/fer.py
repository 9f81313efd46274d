#!/usr/bin/env python3
# ==============================================================================
# fer.py : frame error rate of the bit-true and float decoders
# ==============================================================================

import os

# One thread a worker, because the workers already fill the cores
for _name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import argparse
import math
import multiprocessing
import sys
import time
import zlib

import numpy as np
from scipy import optimize

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from cpd_model import channel, code, decoder, floatref  # noqa: E402

# ------------------------------------------------------------------------------
# Operating points
# ------------------------------------------------------------------------------
NB          = 0.05
TARGET      = 1e-2
GAP_LIMIT   = 0.3
COARSE_STEP = 0.25
FINE_STEP   = 0.1
ENOUGH_ERRORS = 50
ROUND_BATCHES = 2

# (name, M code, rate code, first and last coarse point in dB)
CONFIGS = (
    ("M=16 rate 2/3", 0, 2, 3.75, 5.5),
    ("M=64 rate 1/2", 2, 1, 1.0, 2.75),
)
MODELS = ("float", "bit-true")


# ------------------------------------------------------------------------------
# One batch
# ------------------------------------------------------------------------------
def batch_counts(m_code, rate_code, ns_db, index, size):
    """User bits and unsaturated slot counts of one seeded batch.

    The seed depends only on the mode, the point and the batch index, so the
    two decoders see the same codewords and photons.
    """
    key = f"{m_code}/{rate_code}/{ns_db:.3f}/{index}".encode()
    rng = np.random.default_rng(zlib.crc32(key))
    ns = 10.0 ** (ns_db / 10.0)
    user = code.random_user_bits(rng, rate_code, size)
    values = np.stack([code.encode_codeword(row, m_code, rate_code) for row in user])
    slots = code.m_of(m_code)
    mean = np.full(values.shape + (slots,), NB)
    np.put_along_axis(mean, values[..., None], NB + ns, axis=-1)
    return user, values, rng.poisson(mean), ns


def run_batch(job):
    model, m_code, rate_code, ns_db, index, size = job
    user, _, counts, ns = batch_counts(m_code, rate_code, ns_db, index, size)
    if model == "float":
        data, _ = floatref.decode(counts, ns, NB, m_code, rate_code)
    else:
        saturated = np.minimum(counts, channel.COUNT_MAX)
        result = decoder.decode(saturated, channel.ideal_metric(ns, NB), m_code, rate_code,
                                iterations=decoder.MAX_ITER, early_stop=False,
                                batch_size=size)
        data = result["data"]
    errors = int((data != user).any(axis=1).sum())
    return job, errors


def check_channel():
    """The counts given to the bit-true model match the model's own helper."""
    for m_code, rate_code in ((0, 2), (2, 1)):
        key = f"{m_code}/{rate_code}/3.000/0".encode()
        rng = np.random.default_rng(zlib.crc32(key))
        ns = 10.0 ** 0.3
        user = code.random_user_bits(rng, rate_code, 2)
        values = np.stack([code.encode_codeword(row, m_code, rate_code) for row in user])
        helper = channel.slot_counts(values, m_code, ns, NB, rng)
        _, _, counts, _ = batch_counts(m_code, rate_code, 3.0, 0, 2)
        if not np.array_equal(np.minimum(counts, channel.COUNT_MAX), helper):
            sys.exit("fer: counts differ from the model's channel helper")


# ------------------------------------------------------------------------------
# Points and threshold
# ------------------------------------------------------------------------------
def run_points(pool, points, codewords, batch_sizes, cache, log, report_only=False):
    """Frame errors at every (model, config, dB) point.

    Batches run in rounds over all points, and a point stops once it has
    ENOUGH_ERRORS errors. Finished batches are kept in the cache file, so a
    run that was stopped resumes where it was.
    """
    done_jobs = read_cache(cache)
    pending = []
    for model, config, ns_db in points:
        size = min(batch_sizes[config[1]], codewords)
        pending.append([(model, config[1], config[2], round(ns_db, 3), index, size)
                        for index in range(math.ceil(codewords / size))])
    totals = {}
    ran = 0
    with open(cache, "a", encoding="utf-8") as handle:
        while any(pending):
            todo = []
            for jobs in pending:
                while jobs and jobs[0] in done_jobs:
                    add_batch(totals, jobs[0], done_jobs.pop(jobs[0]))
                    jobs.pop(0)
                if jobs and (totals.get(jobs[0][:4], (0, 0))[1] >= ENOUGH_ERRORS or
                             clean_below(totals, jobs[0], codewords)):
                    jobs.clear()
                if jobs and not report_only:
                    todo += jobs[:ROUND_BATCHES]
                    del jobs[:ROUND_BATCHES]
                elif report_only:
                    jobs.clear()
            for job, errors in pool.imap_unordered(run_batch, todo):
                add_batch(totals, job, errors)
                handle.write("\t".join(str(field) for field in job) + f"\t{errors}\n")
                handle.flush()
                ran += 1
                if ran % 20 == 0:
                    log(f"  {ran} batches run")
    log(f"  {ran} batches run in all")
    return totals


def clean_below(totals, job, codewords):
    """True when a lower point of the same series is already well below 1e-2.

    The FER falls with ns, so the points above it add nothing to the fit.
    """
    for key, (frames, errs) in totals.items():
        if (key[:3] == job[:3] and key[3] < job[3] and frames >= codewords / 2 and
                errs / frames < TARGET / 4):
            return True
    return False


def add_batch(totals, job, errors):
    key = job[:4]
    frames, errs = totals.get(key, (0, 0))
    totals[key] = (frames + job[5], errs + errors)


def read_cache(cache):
    done = {}
    if os.path.exists(cache):
        with open(cache, encoding="utf-8") as handle:
            for line in handle:
                fields = line.split()
                if len(fields) != 7:
                    continue
                job = (fields[0], int(fields[1]), int(fields[2]), float(fields[3]),
                       int(fields[4]), int(fields[5]))
                done[job] = int(fields[6])
    return done


def threshold(rows):
    """dB at FER 1e-2 from a binomial maximum-likelihood fit.

    log10(FER) is taken as a straight line over dB across the waterfall, and
    every point below FER 0.5 enters, error-free points included.
    """
    usable = [(db, frames, errs) for db, frames, errs in rows if errs / frames < 0.5]
    if len(usable) < 2 or not any(errs for _, _, errs in usable):
        return None
    db = np.array([u[0] for u in usable])
    frames = np.array([u[1] for u in usable], dtype=float)
    errs = np.array([u[2] for u in usable], dtype=float)

    def cost(params):
        fer = np.clip(10.0 ** (params[0] + params[1] * (db - db.mean())), 1e-12, 1 - 1e-12)
        return -np.sum(errs * np.log(fer) + (frames - errs) * np.log1p(-fer))

    start = np.array([math.log10(max(errs.sum() / frames.sum(), 1e-4)), -5.0])
    fit = optimize.minimize(cost, start, method="Nelder-Mead",
                            options={"xatol": 1e-6, "fatol": 1e-9, "maxiter": 4000})
    offset, slope = fit.x
    if not fit.success or slope >= 0:
        return None
    return db.mean() + (math.log10(TARGET) - offset) / slope


# ------------------------------------------------------------------------------
# Main
# ------------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="FER of the bit-true and float decoders.")
    parser.add_argument("--out", default="build/fer")
    parser.add_argument("--procs", type=int, default=max(1, min(4, os.cpu_count() - 2)))
    parser.add_argument("--coarse", type=int, default=32, help="codewords per coarse point")
    parser.add_argument("--fine", type=int, default=600, help="codewords per fine point")
    parser.add_argument("--report-only", action="store_true",
                        help="tabulate the cached batches without running more")
    parser.add_argument("--mode", action="append", help="run only this mode, e.g. 'M=64 rate 1/2'")
    args = parser.parse_args()
    configs = [c for c in CONFIGS if not args.mode or c[0] in args.mode]

    os.makedirs(args.out, exist_ok=True)
    log_file = open(os.path.join(args.out, "fer.log"), "a", encoding="utf-8")

    def log(text):
        line = f"{time.strftime('%H:%M:%S')} {text}"
        print(line, flush=True)
        log_file.write(line + "\n")
        log_file.flush()

    check_channel()
    batch_sizes = {0: 32, 2: 16}
    cache = os.path.join(args.out, "batches.tsv")
    pool = multiprocessing.Pool(args.procs)
    started = time.time()

    # Coarse grid
    coarse = []
    for config in configs:
        for model in MODELS:
            steps = int(round((config[4] - config[3]) / COARSE_STEP))
            coarse += [(model, config, config[3] + n * COARSE_STEP) for n in range(steps + 1)]
    log(f"coarse grid, {len(coarse)} points of {args.coarse} codewords")
    coarse_totals = run_points(pool, coarse, args.coarse, batch_sizes, cache, log,
                               args.report_only)

    # Widen the grid until it holds a failing and an error-free point
    for _ in range(8):
        extra = []
        for config in configs:
            for model in MODELS:
                rows = sorted((key[3], *value) for key, value in coarse_totals.items()
                              if key[0] == model and key[1:3] == config[1:3])
                if rows[0][2] < rows[0][1] / 2:
                    extra += [(model, config, rows[0][0] - n * COARSE_STEP) for n in (1, 2)]
                if rows[-1][2] > 0:
                    extra += [(model, config, rows[-1][0] + n * COARSE_STEP) for n in (1, 2)]
        if not extra:
            break
        log(f"coarse grid widened by {len(extra)} points")
        coarse_totals.update(run_points(pool, extra, args.coarse, batch_sizes, cache, log,
                                        args.report_only))

    # Fine grid from the last failing to the first error-free coarse point
    fine = []
    for config in configs:
        for model in MODELS:
            rows = sorted((key[3], *value) for key, value in coarse_totals.items()
                          if key[0] == model and key[1:3] == config[1:3])
            clean = [db for db, _, errs in rows if errs == 0]
            for db, frames, errs in rows:
                log(f"coarse {config[0]:<14} {model:<8} {db:5.2f} dB {errs:3d}/{frames}")
            if not clean:
                log(f"{config[0]} {model}: FER never below 1/{args.coarse} up to {config[4]} dB")
                continue
            failing = [db for db, frames, errs in rows if errs >= frames / 4 and db < clean[0]]
            low = failing[-1] if failing else clean[0] - COARSE_STEP
            count = int(math.floor((clean[0] - low) / FINE_STEP + 1e-6))
            fine += [(model, config, clean[0] - n * FINE_STEP) for n in range(count + 1)]
    log(f"fine grid, {len(fine)} points of {args.fine} codewords")
    fine_totals = run_points(pool, fine, args.fine, batch_sizes, cache, log, args.report_only)
    pool.close()
    pool.join()

    # Table
    lines = [f"FER at nb = {NB}, 8 iterations, no early stopping, threshold at FER {TARGET}",
             f"{args.fine} codewords per fine point, {args.coarse} per coarse point",
             "",
             f"{'Mode':<15} {'Model':<9} {'dB':>6}  {'Frames':>6}  {'Errors':>6}  {'FER':>8}"]
    result = {}
    for config in configs:
        for model in MODELS:
            rows = sorted((key[3], *value) for key, value in fine_totals.items()
                          if key[0] == model and key[1:3] == config[1:3])
            for db, frames, errs in rows:
                lines.append(f"{config[0]:<15} {model:<9} {db:6.2f}  {frames:6d}  {errs:6d}  "
                             f"{errs / frames:8.4f}")
            result[(config[0], model)] = threshold(rows)
    lines += ["", f"{'Mode':<15} {'Float dB':>9} {'Bit-true dB':>12} {'Gap dB':>7}  "
              f"{'90% interval':>14}  Verdict"]
    failed = False
    for config in configs:
        ref = result[(config[0], "float")]
        dut = result[(config[0], "bit-true")]
        if ref is None or dut is None:
            lines.append(f"{config[0]:<15} {fmt(ref):>9} {fmt(dut):>12} {'-':>7}  no threshold")
            failed = True
            continue
        gap = dut - ref
        low, high = gap_interval(fine_totals, config)
        verdict = "pass" if gap <= GAP_LIMIT else "fail"
        failed |= verdict == "fail"
        lines.append(f"{config[0]:<15} {ref:9.3f} {dut:12.3f} {gap:7.3f}  "
                     f"{low:6.3f} {high:6.3f}  {verdict}")
    lines.append("Thresholds come from a binomial maximum-likelihood fit of log10(FER) over dB.")
    lines.append("The interval comes from 200 binomial resamples of every point.")
    lines.append(f"run time {time.time() - started:.0f} s on {args.procs} processes")

    table = "\n".join(lines) + "\n"
    with open(os.path.join(args.out, "fer_table.txt"), "w", encoding="utf-8") as handle:
        handle.write(table)
    print(table)
    return 1 if failed else 0


def gap_interval(totals, config, resamples=200):
    """5th and 95th percentiles of the gap under binomial resampling."""
    rng = np.random.default_rng(1)
    series = {}
    for model in MODELS:
        series[model] = sorted((key[3], *value) for key, value in totals.items()
                               if key[0] == model and key[1:3] == config[1:3])
    gaps = []
    for _ in range(resamples):
        values = []
        for model in MODELS:
            rows = [(db, frames, int(rng.binomial(frames, errs / frames)))
                    for db, frames, errs in series[model]]
            values.append(threshold(rows))
        if None not in values:
            gaps.append(values[1] - values[0])
    if len(gaps) < resamples // 2:
        return float("nan"), float("nan")
    return float(np.percentile(gaps, 5)), float(np.percentile(gaps, 95))


def fmt(value):
    return "-" if value is None else f"{value:.3f}"


if __name__ == "__main__":
    sys.exit(main())
