#!/usr/bin/env python3
# =============================================================================
# cent_ref.py : centroid cases and expected results
# =============================================================================

import argparse
import os
import random
from fractions import Fraction

SUM_MAX = (1 << 28) - 1
SIGMA_MAX = 4 * SUM_MAX
SIG_MIN_FLOOR = 16
FULL_SCALE = 4096 * 65535
RATIO_MAX = (1 << 15) - 1
RATIO_MIN = -(1 << 15)
ACCURACY_LSB = 2
MANTISSAS_PER_POSITION = 160


# -----------------------------------------------------------------------------
# Centroid arithmetic of the Controller chapter, section 2
# -----------------------------------------------------------------------------
def seed(index):
    # round(4096 / (1 + (index + 0.5) / 128)), halves up
    value = Fraction(4096 * 256, 257 + 2 * index) + Fraction(1, 2)
    return value.numerator // value.denominator


SEEDS = [seed(index) for index in range(128)]


def sat16(value):
    return max(RATIO_MIN, min(RATIO_MAX, value))


def ratio(diff, sigma):
    position = sigma.bit_length() - 1
    mantissa = (sigma << (29 - position)) >> 6
    seed_value = SEEDS[(mantissa >> 16) & 0x7F]
    product = mantissa * seed_value
    correction = ((1 << 36) - product) >> 12
    recip = (seed_value * correction + (1 << 14)) >> 15
    return sat16((diff * recip + (1 << (position + 4))) >> (position + 5))


def centroid(case):
    """Returns timeout, dark, sigma, e_x, e_y."""
    if case["timeout"]:
        return 1, 1, 0, 0, 0
    a, b, c, d = (max(s - k, 0) for s, k in zip(case["sums"], case["dark"]))
    sigma = a + b + c + d
    diff_x = (a + d) - (b + c)
    diff_y = (a + b) - (c + d)
    if sigma < case["sig_min"]:
        return 0, 1, sigma, 0, 0
    return 0, 0, sigma, ratio(diff_x, sigma), ratio(diff_y, sigma)


def exact(case):
    a, b, c, d = (max(s - k, 0) for s, k in zip(case["sums"], case["dark"]))
    sigma = a + b + c + d
    if case["timeout"] or sigma < case["sig_min"]:
        return 0.0, 0.0
    return tuple(
        max(float(RATIO_MIN), min(float(RATIO_MAX), 32768.0 * diff / sigma))
        for diff in ((a + d) - (b + c), (a + b) - (c + d)))


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def make_case(quads, dark=(0, 0, 0, 0), sig_min=SIG_MIN_FLOOR, timeout=0):
    sums = [q + k for q, k in zip(quads, dark)]
    assert all(0 <= s <= SUM_MAX for s in sums)
    return {"timeout": timeout, "sums": sums, "dark": list(dark), "sig_min": sig_min}


def split(rng, sigma):
    """Four quadrant values of one sum, each within a 28-bit sum."""
    quads = []
    left = sigma
    for remaining in (3, 2, 1):
        low = max(0, left - remaining * SUM_MAX)
        high = min(SUM_MAX, left)
        quads.append(rng.randint(low, high))
        left -= quads[-1]
    quads.append(left)
    rng.shuffle(quads)
    return quads


def random_darks(rng, quads):
    if rng.random() < 0.5:
        return [0, 0, 0, 0]
    return [rng.randint(0, min(SUM_MAX - q, 1 << rng.randint(0, 27))) for q in quads]


def position_cases(rng):
    cases = []
    for position in range(4, 30):
        low = 1 << position
        high = min(SIGMA_MAX, (low << 1) - 1)
        sigmas = [low, high, low | (1 << max(position - 1, 0))]
        sigmas += [rng.randint(low, high) for _ in range(MANTISSAS_PER_POSITION)]
        for sigma in sigmas:
            quads = split(rng, sigma)
            sig_min = rng.choice([SIG_MIN_FLOOR, rng.randint(SIG_MIN_FLOOR, sigma)])
            cases.append(make_case(quads, random_darks(rng, quads), sig_min))
    return cases


def full_scale_cases(rng):
    cases = []
    sigmas = [SIG_MIN_FLOOR, 17, 255, 4096, 65535, FULL_SCALE, SUM_MAX]
    sigmas += [rng.randint(SIG_MIN_FLOOR, SUM_MAX) for _ in range(24)]
    for sigma in sigmas:
        for quadrant in range(4):
            quads = [0, 0, 0, 0]
            quads[quadrant] = sigma
            cases.append(make_case(quads))
        for first in range(4):
            second = (first + 1) % 4
            for share in (Fraction(1, 2), Fraction(1, 3), None):
                quads = [0, 0, 0, 0]
                part = rng.randint(0, sigma) if share is None else int(sigma * share)
                quads[first] = part
                quads[second] = sigma - part
                cases.append(make_case(quads))
    # Every quadrant at full scale, then pairs
    cases.append(make_case([FULL_SCALE] * 4))
    for first in range(4):
        quads = [0, 0, 0, 0]
        quads[first] = FULL_SCALE
        quads[(first + 1) % 4] = FULL_SCALE
        cases.append(make_case(quads))
        quads = [FULL_SCALE] * 4
        quads[first] = 0
        cases.append(make_case(quads))
    return cases


def threshold_cases(rng):
    cases = []
    sig_mins = [SIG_MIN_FLOOR, SIG_MIN_FLOOR + 1, 1000, 1 << 20, SIGMA_MAX - 1]
    sig_mins += [rng.randint(SIG_MIN_FLOOR, SIGMA_MAX - 1) for _ in range(20)]
    for sig_min in sig_mins:
        for sigma in (sig_min - 1, sig_min, sig_min + 1):
            if sigma > 4 * SUM_MAX:
                continue
            quads = split(rng, sigma)
            cases.append(make_case(quads, random_darks(rng, quads), sig_min))
    return cases


def dark_offset_cases(rng):
    cases = []
    for _ in range(60):
        sums = [rng.randint(0, SUM_MAX >> rng.randint(0, 20)) for _ in range(4)]
        over = rng.randint(1, 15)
        dark = []
        for quadrant, value in enumerate(sums):
            if over >> quadrant & 1:
                dark.append(rng.randint(value, SUM_MAX))
            else:
                dark.append(rng.randint(0, value))
        cases.append({"timeout": 0, "sums": sums, "dark": dark, "sig_min": SIG_MIN_FLOOR})
    return cases


def timeout_cases(rng):
    cases = []
    for _ in range(20):
        sums = [rng.randint(0, SUM_MAX) for _ in range(4)]
        cases.append({"timeout": 1, "sums": sums, "dark": [0, 0, 0, 0], "sig_min": SIG_MIN_FLOOR})
    return cases


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Write centroid cases and expected results.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    cases = (position_cases(rng) + full_scale_cases(rng) + threshold_cases(rng)
             + dark_offset_cases(rng) + timeout_cases(rng))
    rng.shuffle(cases)

    worst = 0.0
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "cases.txt"), "w", encoding="ascii") as case_file, \
         open(os.path.join(args.out, "expected.txt"), "w", encoding="ascii") as expected_file:
        for case in cases:
            timeout, dark, sigma, ratio_x, ratio_y = centroid(case)
            exact_x, exact_y = exact(case)
            if not dark:
                error = max(abs(ratio_x - exact_x), abs(ratio_y - exact_y))
                if error > ACCURACY_LSB:
                    raise SystemExit(f"cent_ref: {error:.3f} LSB from the exact ratio, {case}")
                worst = max(worst, error)
            fields = [case["timeout"], *case["sums"], *case["dark"], case["sig_min"]]
            case_file.write(" ".join(f"{value:x}" for value in fields) + "\n")
            expected_file.write(
                f"{timeout:x} {dark:x} {sigma:x} {ratio_x & 0xFFFF:x} {ratio_y & 0xFFFF:x} "
                f"{exact_x:.6f} {exact_y:.6f}\n")
    print(f"cent_ref: {len(cases)} cases, largest error {worst:.3f} LSB")


if __name__ == "__main__":
    main()
