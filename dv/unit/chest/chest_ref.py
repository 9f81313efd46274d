# =============================================================================
# chest_ref.py : channel estimate reference and test case writer
# =============================================================================

import argparse
import math

import numpy as np

SYMBOLS = {16: 4200, 32: 3360, 64: 2800, 128: 2400}


# -----------------------------------------------------------------------------
# Estimate arithmetic
# -----------------------------------------------------------------------------
def log_units(value):
    pos = value.bit_length() - 1
    mant = ((value << 6) >> pos) & 63
    return 64 * pos + round(64 * math.log2(1 + (2 * mant + 1) / 128))


def slope_index(data_sum, guard_sum, m):
    diff = data_sum - 4 * guard_sum
    ratio_log = log_units(max(diff, 1)) - log_units(max(guard_sum, 1)) + 64 * (m + 2)
    index = min(255, max(0, ((ratio_log + 4) >> 3) + 64))
    return 0 if diff <= 0 else index


def slope_value(index):
    return min(4095, round(256 * math.log(1 + 2 ** ((index - 64) / 8))))


def estimate(data_sum, guard_sum, m):
    order = 16 << m
    symbols = SYMBOLS[order]
    diff = data_sum - 4 * guard_sum
    x = max(diff, 1)
    y = max(guard_sum, 1)
    slope = slope_value(slope_index(data_sum, guard_sum, m))
    table = [min(63, (k * slope + 32) >> 6) for k in range(16)]
    ns = min(65535, (x * round(2**27 / symbols) + 2**18) >> 19)
    nb = min(65535, (y * round(2**32 / (symbols * order)) + 2**17) >> 18)
    return table, ns, nb


# -----------------------------------------------------------------------------
# Beat streams
# -----------------------------------------------------------------------------
def codeword_beats(rng, m, ns, nb, symbols):
    order = 16 << m
    counts = rng.poisson(nb, (symbols, order))
    counts[np.arange(symbols), rng.integers(order, size=symbols)] += rng.poisson(ns, symbols)
    counts = np.minimum(counts, 15)
    guards = np.minimum(rng.poisson(nb, (symbols, order // 4)), 15).sum(axis=1)
    weights = 1 << (4 * np.arange(8, dtype=np.int64))
    words = (counts.reshape(symbols, order // 8, 8).astype(np.int64) * weights).sum(axis=2)
    data_sum = int(counts.sum())
    guard_sum = int(guards.sum())
    beats = []
    for symbol in range(symbols):
        for b in range(order // 8):
            last = b == order // 8 - 1
            beats.append((int(words[symbol, b]), last, int(guards[symbol]) if last else 0))
    return beats, data_sum, guard_sum


def pack(beat, first, last, m):
    word, sym_last, guard = beat
    guard = guard if sym_last else 0x155
    return f"1 {int(first)} {int(last)} {m} {int(sym_last)} {guard:03x} {word:08x}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    cases = []
    for m in range(4):
        for ns in (0.0, 0.02, 0.3, 1.0, 2.0, 6.0):
            for nb in (0.0, 0.0002, 0.005, 0.05, 0.6):
                cases.append((m, ns, nb, SYMBOLS[16 << m]))
    for _ in range(60):
        m = int(rng.integers(4))
        cases.append((m, float(rng.uniform(0, 12)), float(rng.uniform(0, 3)),
                      int(rng.integers(1, 40))))
    cases.append((0, 15.0, 15.0, 50))

    lines = []
    expected = []
    for number, (m, ns, nb, symbols) in enumerate(cases):
        beats, data_sum, guard_sum = codeword_beats(rng, m, ns, nb, symbols)
        table, est_ns, est_nb = estimate(data_sum, guard_sum, m)
        packed = sum(entry << (6 * k) for k, entry in enumerate(table))
        expected.append(f"{packed:024x} {est_ns:04x} {est_nb:04x}")
        for index, beat in enumerate(beats):
            lines.append(pack(beat, index == 0, index == len(beats) - 1, m))
            if rng.random() < 0.05:
                lines.append("0 0 0 0 0 000 00000000")
        if number % 3 == 0:
            lines.extend(["0 0 0 0 0 000 00000000"] * 12)

    with open(f"{args.out}/beats.txt", "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(f"{args.out}/expected.txt", "w", encoding="ascii") as handle:
        handle.write("\n".join(expected) + "\n")


if __name__ == "__main__":
    main()
