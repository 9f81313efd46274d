# =============================================================================
# chest_accuracy.py : metric slope accuracy against the exact formula
# =============================================================================

import argparse
import math
import sys

import numpy as np

from chest_ref import estimate, slope_index, slope_value

SLOPE_LIMIT = 0.27
RELATIVE_LIMIT = 0.062
ENTRY_LIMIT = 3
SLOPE_TOP = 4095 / 64


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pairs", type=int, default=50000)
    parser.add_argument("--seed", type=int, default=2)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    worst_slope = 0.0
    worst_relative = 0.0
    worst_entry = 0
    for m in range(4):
        order = 16 << m
        for _ in range(args.pairs):
            guard_sum = int(rng.integers(1, 2 ** int(rng.integers(1, 22))))
            signal = int(rng.integers(1, 2 ** int(rng.integers(1, 24))))
            exact = 4 * math.log1p(order / 4 * signal / guard_sum)
            data_sum = signal + 4 * guard_sum
            slope = slope_value(slope_index(data_sum, guard_sum, m)) / 64
            if exact > SLOPE_TOP:
                continue
            table, _, _ = estimate(data_sum, guard_sum, m)
            error = abs(slope - exact)
            worst_slope = max(worst_slope, error)
            if exact >= 1:
                worst_relative = max(worst_relative, error / exact)
            for k in range(16):
                worst_entry = max(worst_entry, abs(table[k] - min(63, math.floor(k * exact + 0.5))))

    print(f"worst table entry error {worst_entry}")
    print(f"worst slope error {worst_slope:.3f}, relative {worst_relative:.3f} from a slope of 1")
    failed = worst_entry > ENTRY_LIMIT or worst_slope > SLOPE_LIMIT \
        or worst_relative > RELATIVE_LIMIT
    print("FAIL" if failed else "PASS")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
