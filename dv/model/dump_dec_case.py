#!/usr/bin/env python3
# ==============================================================================
# dump_dec_case.py : SISO unit-test case writer
# ==============================================================================

import argparse
import hashlib
import os
import sys

import numpy as np

from cpd_model import channel
from cpd_model import code
from cpd_model import decoder

# ------------------------------------------------------------------------------
# Standard set
# ------------------------------------------------------------------------------
NB_STANDARD = 0.05

# ns per (M, rate) for a decode within about three iterations and for one
# near the decoder threshold, both at nb = 0.05
NS_EASY = {16: (1.4, 2.0, 3.0), 32: (1.5, 2.0, 3.0), 64: (1.6, 2.2, 3.2), 128: (1.8, 2.4, 3.4)}
NS_HARD = {16: (1.0, 1.4, 2.2), 32: (1.1, 1.5, 2.3), 64: (1.2, 1.6, 2.4), 128: (1.2, 1.7, 2.6)}

RATE_TAGS = ("r13", "r12", "r23")


def seed_of(name):
    """Integer seed of a named seed."""
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little")


def rate_code_of(text):
    text = str(text)
    if text in code.RATE_NAMES:
        return code.RATE_NAMES.index(text)
    return int(text)


# ------------------------------------------------------------------------------
# Case writer
# ------------------------------------------------------------------------------
def write_lines(path, lines):
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def llr_lines(memory):
    return ["%02x" % (int(x) & 0x3F) for x in memory]


def word_lines(bits, words):
    return ["%016x" % w for w in decoder.pack_words(bits, words)]


def write_case(folder, name, big_m, rate_code, ns, nb, iterations, early_stop, seed):
    """Encode, transmit and decode one codeword, and write its case directory."""
    m_code = code.M_OF_CODE.index(big_m)
    rng = np.random.default_rng(seed_of(seed))
    user = code.random_user_bits(rng, rate_code)
    values = code.encode_codeword(user, m_code, rate_code)
    counts = channel.slot_counts(values, m_code, ns, nb, rng)
    metric = channel.ideal_metric(ns, nb)
    res = decoder.decode(counts[None], metric, m_code, rate_code, iterations=iterations,
                         early_stop=bool(early_stop), record=True)

    path = os.path.join(folder, name)
    os.makedirs(path, exist_ok=True)
    write_lines(os.path.join(path, "mode.txt"),
                ["m_code %d" % m_code, "rate %d" % rate_code,
                 "iterations %d" % iterations, "early_stop %d" % int(bool(early_stop))])
    write_lines(os.path.join(path, "metric.hex"), ["%02x" % t for t in metric])
    write_lines(os.path.join(path, "counts.hex"), channel.count_hex_lines(counts, m_code))
    for i in range(int(res["inner_phases"][0])):
        write_lines(os.path.join(path, "inner_out_%d.hex" % (i + 1)),
                    llr_lines(res["inner_out"][i][0]))
    for i in range(int(res["outer_phases"][0])):
        write_lines(os.path.join(path, "outer_out_%d.hex" % (i + 1)),
                    llr_lines(res["outer_out"][i][0]))
        write_lines(os.path.join(path, "dec_%d.hex" % (i + 1)),
                    word_lines(res["dec"][i][0], code.DEC_WORDS))
        write_lines(os.path.join(path, "crc_%d.txt" % (i + 1)), ["%d" % int(res["crc"][i][0])])
    words = code.data_words(rate_code)
    write_lines(os.path.join(path, "data.hex"), word_lines(res["data"][0], words))
    write_lines(os.path.join(path, "user.hex"), word_lines(user, words))
    return res


def standard_cases():
    """(name, M, rate, ns, nb, iterations, early_stop, seed) of the standard set."""
    cases = []
    for big_m in code.M_OF_CODE:
        for rate_code, tag in enumerate(RATE_TAGS):
            base = "m%d%s" % (big_m, tag)
            easy = NS_EASY[big_m][rate_code]
            hard = NS_HARD[big_m][rate_code]
            cases.append((base + "_easy", big_m, rate_code, easy, NB_STANDARD, 8, 1, base + "_easy"))
            cases.append((base + "_hard", big_m, rate_code, hard, NB_STANDARD, 8, 0, base + "_hard"))
            cases.append((base + "_first", big_m, rate_code, easy, NB_STANDARD, 1, 0, base + "_first"))
    return cases


# ------------------------------------------------------------------------------
# Command line
# ------------------------------------------------------------------------------
def main(argv=None):
    parser = argparse.ArgumentParser(description="Write SISO unit-test case directories.")
    sub = parser.add_subparsers(dest="mode", required=True)

    one = sub.add_parser("case", help="write one case")
    one.add_argument("--out", required=True, help="folder that receives the case directory")
    one.add_argument("--name", required=True)
    one.add_argument("--m", type=int, choices=code.M_OF_CODE, required=True)
    one.add_argument("--rate", required=True, help="rate code 0..2 or 1/3, 1/2, 2/3")
    one.add_argument("--ns", type=float, required=True)
    one.add_argument("--nb", type=float, required=True)
    one.add_argument("--iterations", type=int, default=8)
    one.add_argument("--early-stop", type=int, choices=(0, 1), default=0)
    one.add_argument("--seed", help="named seed, the case name when absent")

    std = sub.add_parser("standard", help="write the standard set")
    std.add_argument("--out", required=True)
    std.add_argument("--only", help="write only cases whose name contains this text")

    args = parser.parse_args(argv)
    if args.mode == "case":
        if not 1 <= args.iterations <= decoder.MAX_ITER:
            parser.error("iterations must be 1 to %d" % decoder.MAX_ITER)
        res = write_case(args.out, args.name, args.m, rate_code_of(args.rate), args.ns,
                         args.nb, args.iterations, args.early_stop, args.seed or args.name)
        print("%s: crc %d after %d iterations" % (args.name, res["crc_ok"][0],
                                                  res["iterations"][0]))
        return 0

    for case in standard_cases():
        if args.only and args.only not in case[0]:
            continue
        res = write_case(args.out, *case)
        print("%s: crc %d after %d iterations" % (case[0], res["crc_ok"][0],
                                                  res["iterations"][0]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
