#!/usr/bin/env python3
# =============================================================================
# summary.py : cell, macro and slack summary of a synthesis run
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

MACRO_RE = re.compile(r"^macro (fake(?:ram7?|regfile)_(\d+)x(\d+)) (\S+)$")
AREA_RE = re.compile(r"Chip area for (?:top )?module .*: ([0-9.]+)")
CELLS_RE = re.compile(r"^cells (\d+)$")
FLOPS_RE = re.compile(r"^flops (\d+)$")
WNS_RE = re.compile(r"^worst slack max (\S+)")
TNS_RE = re.compile(r"^tns max (\S+)")
HOLD_RE = re.compile(r"^worst slack min (\S+)")


class ParseError(Exception):
    pass


def section(text, name):
    match = re.search(rf"^SECTION {name}\n(.*?)(?=^SECTION )", text, re.S | re.M)
    if not match:
        raise ParseError(f"no section {name} in the timing report")
    return match.group(1)


def number(pattern, text, what):
    for line in text.splitlines():
        match = pattern.search(line)
        if match:
            return float(match.group(1))
    raise ParseError(f"no {what}")


# The last area line is the top module, also in a hierarchical netlist
def parse_area(path):
    areas = [float(match.group(1)) for match in AREA_RE.finditer(Path(path).read_text())]
    if not areas:
        raise ParseError(f"no area in {path}")
    return areas[-1]


# Tiles are grouped by the wrapper that holds them, with array indices folded
def parse_macros(text):
    groups = {}
    for line in text.splitlines():
        match = MACRO_RE.match(line)
        if not match:
            continue
        macro, depth, width, name = match.groups()
        wrapper = re.sub(r"\[\d+\]", "[*]", name.split(".g_macros")[0])
        key = f"{wrapper} {macro}"
        entry = groups.setdefault(key, {"wrapper": wrapper, "macro": macro, "tiles": 0, "bits": 0})
        entry["tiles"] += 1
        entry["bits"] += int(depth) * int(width)
    return sorted(groups.values(), key=lambda entry: entry["wrapper"])


def parse_sta(path):
    text = Path(path).read_text()
    errors = [line for line in text.splitlines() if line.startswith(("Error", "Warning: no"))]
    if errors:
        raise ParseError(f"timing run failed: {errors[0]}")
    cells = section(text, "cells")
    summary = section(text, "wns")
    endpoints = section(text, "endpoints")
    rows = []
    for line in endpoints.splitlines():
        fields = line.split()
        if len(fields) >= 3 and re.fullmatch(r"-?[0-9.]+", fields[-1]):
            rows.append(line.rstrip())
    if not rows:
        raise ParseError("no endpoints in the timing report")
    return {
        "cells": int(number(CELLS_RE, cells, "cell count")),
        "flops": int(number(FLOPS_RE, cells, "flop count")),
        "macros": parse_macros(cells),
        "wns": number(WNS_RE, summary, "worst setup slack"),
        "tns": number(TNS_RE, summary, "total negative slack"),
        "hold": number(HOLD_RE, section(text, "hold"), "worst hold slack"),
        "endpoints": rows,
    }


def summarize(args):
    area = parse_area(args.stat)
    timing = parse_sta(args.sta)
    cells = timing["cells"]
    flops = timing["flops"]
    macros = timing["macros"]
    result = {
        "design": args.design,
        "area_um2": area,
        "macro_tiles": sum(entry["tiles"] for entry in macros),
        "macro_bits": sum(entry["bits"] for entry in macros),
        **timing,
    }
    Path(args.out).write_text(json.dumps(result, indent=1) + "\n")

    print(f"{args.design}: {cells} cells, {area:.0f} um2, {flops} flops, "
          f"{result['macro_tiles']} macro tiles ({result['macro_bits']} bits)")
    for entry in macros:
        print(f"  {entry['wrapper']:60} {entry['tiles']:4} x {entry['macro']:20} {entry['bits']:9}")
    for row in timing["endpoints"][:10]:
        print(f"  {row}")
    verdict = "met" if timing["wns"] >= 0 else "MISSED"
    print(f"{args.design}: worst setup slack {timing['wns']:.1f} ps, "
          f"TNS {timing['tns']:.1f} ps, hold {timing['hold']:.1f} ps, timing {verdict}")
    return 0 if timing["wns"] >= 0 else 1


# One row a design; a design with no summary fails the table
def table(paths):
    status = 0
    print(f"{'Design':12} {'Cells':>8} {'Area um2':>9} {'Flops':>7} {'Tiles':>6} "
          f"{'Macro bits':>11} {'WNS ps':>8} {'TNS ps':>10}  Target")
    for path in paths:
        design = Path(path).parent.name
        try:
            result = json.loads(Path(path).read_text())
        except (OSError, ValueError):
            print(f"{design:12} not run")
            status = 1
            continue
        print(f"{design:12} {result['cells']:8} {result['area_um2']:9.0f} {result['flops']:7} "
              f"{result['macro_tiles']:6} {result['macro_bits']:11} {result['wns']:8.1f} "
              f"{result['tns']:10.1f}  make synth DESIGN={design}")
        if result["wns"] < 0:
            status = 1
    return status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--design")
    parser.add_argument("--stat")
    parser.add_argument("--sta")
    parser.add_argument("--out")
    parser.add_argument("--table", nargs="+")
    args = parser.parse_args()
    try:
        return table(args.table) if args.table else summarize(args)
    except (OSError, ParseError) as error:
        print(f"summary: {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
