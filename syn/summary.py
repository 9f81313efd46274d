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
RUN_RE = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")
STAT_CELLS_RE = re.compile(r"^\s+(\d+)\s+\S+ cells$", re.M)
SLACK = r"(-?[0-9.]+|none)"
CORNER_RE = re.compile(rf"^(\w+) setup {SLACK} hold {SLACK}$")
RESET_RE = re.compile(rf"^(\w+) (\w+) setup {SLACK} hold {SLACK}$")
COPIES_RE = re.compile(r"^srst_copies (\d+)$")

CORNERS = ("wc", "bc")
RESET_GROUPS = ("srst_in", "srst_out", "rst_n", "rst_n_axil")

# Designs that hold a soft reset copy, and those with the AXI4-Lite port
SRST_DESIGNS = {"cpd_top", "cpd_ctl", "cpd_ingest", "cpd_track", "cpd_acq", "cpd_chest",
                "cpd_cwbuf", "cpd_inner", "cpd_inner_engine", "cpd_outer", "cpd_seq",
                "cpd_dbuf", "cpd_pnr_inner", "cpd_pnr_outer"}
AXIL_DESIGNS = {"cpd_top", "cpd_ctl"}

# The LLR memory takes i_rst_n for its assertions only, so no timed path
# starts there
RST_N_FREE_DESIGNS = {"cpd_llrmem"}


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


# The last area line is the top module, also in a hierarchical netlist. A
# netlist joined from several runs adds their areas, each times its count.
def parse_area(paths):
    total = 0.0
    for spec in paths:
        path, _, count = spec.partition(":")
        areas = [float(match.group(1)) for match in AREA_RE.finditer(Path(path).read_text())]
        if not areas:
            raise ParseError(f"no area in {path}")
        total += areas[-1] * int(count or 1)
    return total


# Cells of the top module of an untimed netlist, black boxes included
def parse_stat_cells(path):
    text = Path(path).read_text()
    counts = [int(match.group(1)) for match in STAT_CELLS_RE.finditer(text)]
    if not counts:
        raise ParseError(f"no cell count in {path}")
    return counts[-1]


# Wall time and peak memory of the flow steps
def parse_runs(paths):
    seconds = 0.0
    peak_kb = 0
    for path in paths:
        match = RUN_RE.search(Path(path).read_text())
        if not match:
            raise ParseError(f"no run time in {path}")
        hours, minutes, secs, memory = match.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak_kb = max(peak_kb, int(memory))
    return {"run_s": round(seconds), "peak_mb": round(peak_kb / 1024)}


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


# Summary rows end in a slack
def path_rows(text):
    rows = []
    for line in text.splitlines():
        fields = line.split()
        if len(fields) >= 3 and re.fullmatch(r"-?[0-9.]+", fields[-1]):
            rows.append(line.rstrip())
    return rows


def slack(text):
    return None if text == "none" else float(text)


def parse_corners(text):
    corners = {}
    for line in text.splitlines():
        match = CORNER_RE.match(line.strip())
        if match:
            name, setup, hold = match.groups()
            corners[name] = {"setup": slack(setup), "hold": slack(hold)}
    for corner in CORNERS:
        entry = corners.get(corner)
        if not entry or entry["setup"] is None or entry["hold"] is None:
            raise ParseError(f"no slack of corner {corner} in the timing report")
    return corners


# Worst setup and hold of each reset group at each corner. A group with no
# paths is kept as null, and fails only where the design must have it.
def parse_reset(text, design):
    copies = None
    groups = {}
    for line in text.splitlines():
        line = line.strip()
        match = COPIES_RE.match(line)
        if match:
            copies = int(match.group(1))
            continue
        match = RESET_RE.match(line)
        if match:
            group, corner, setup, hold = match.groups()
            groups.setdefault(group, {})[corner] = {"setup": slack(setup), "hold": slack(hold)}
    if copies is None:
        raise ParseError("no soft reset copy count in the timing report")
    needed = set(RESET_GROUPS)
    if design not in SRST_DESIGNS:
        needed -= {"srst_in", "srst_out"}
    if design not in AXIL_DESIGNS:
        needed -= {"rst_n_axil"}
    if design in RST_N_FREE_DESIGNS:
        needed -= {"rst_n"}
    if design in SRST_DESIGNS and copies == 0:
        raise ParseError("no soft reset copy in the netlist")
    for group in RESET_GROUPS:
        for corner in CORNERS:
            entry = groups.get(group, {}).get(corner)
            if entry is None:
                raise ParseError(f"no {group} slack of corner {corner} in the timing report")
            if group in needed and (entry["setup"] is None or entry["hold"] is None):
                raise ParseError(f"no {group} paths at corner {corner} in the timing report")
    return {"srst_copies": copies, **groups}


def parse_sta(path, design):
    text = Path(path).read_text()
    errors = [line for line in text.splitlines() if line.startswith(("Error", "Warning: no"))]
    if errors:
        raise ParseError(f"timing run failed: {errors[0]}")
    cells = section(text, "cells")
    summary = section(text, "wns")
    rows = path_rows(section(text, "endpoints"))
    if not rows:
        raise ParseError("no endpoints in the timing report")
    crossings = {}
    if "SECTION crossings" in text:
        crossings["crossings"] = path_rows(section(text, "crossings"))
        if not crossings["crossings"]:
            raise ParseError("no paths between units in the timing report")
    return {
        "cells": int(number(CELLS_RE, cells, "cell count")),
        "flops": int(number(FLOPS_RE, cells, "flop count")),
        "macros": parse_macros(cells),
        "wns": number(WNS_RE, summary, "worst setup slack"),
        "tns": number(TNS_RE, summary, "total negative slack"),
        "hold": number(HOLD_RE, section(text, "hold"), "worst hold slack"),
        "corners": parse_corners(section(text, "corners")),
        "reset": parse_reset(section(text, "reset"), design),
        "endpoints": rows,
        **crossings,
    }


def summarize(args):
    area = parse_area(args.stat)
    runs = parse_runs(args.logs) if args.logs else {}
    if not args.sta:
        cells = parse_stat_cells(args.stat[0].partition(":")[0])
        result = {"design": args.design, "target": args.target, "untimed": True,
                  "area_um2": area, "cells": cells, **runs}
        Path(args.out).write_text(json.dumps(result, indent=1) + "\n")
        print(f"{args.design}: {cells} cells, {area:.0f} um2, untimed")
        return 0
    timing = parse_sta(args.sta, args.design)
    cells = timing["cells"]
    flops = timing["flops"]
    macros = timing["macros"]
    result = {
        "design": args.design,
        "target": args.target,
        "area_um2": area,
        **runs,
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
    if "crossings" in timing:
        print(f"{args.design}: worst path leaving each unit")
        for row in sorted(timing["crossings"], key=lambda row: float(row.split()[-1])):
            print(f"  {row}")
    for corner, entry in timing["corners"].items():
        print(f"  corner {corner}: setup {entry['setup']:.1f} ps, hold {entry['hold']:.1f} ps")
    reset = timing["reset"]
    print(f"{args.design}: {reset['srst_copies']} soft reset copies, reset paths")
    for group in RESET_GROUPS:
        for corner in CORNERS:
            entry = reset[group][corner]
            setup = "-" if entry["setup"] is None else f"{entry['setup']:.1f}"
            hold = "-" if entry["hold"] is None else f"{entry['hold']:.1f}"
            print(f"  {group:12} {corner}: setup {setup:>8} ps, hold {hold:>8} ps")
    met = timing["wns"] >= 0 and timing["hold"] >= 0
    verdict = "met" if met else "MISSED"
    print(f"{args.design}: worst setup slack {timing['wns']:.1f} ps, "
          f"TNS {timing['tns']:.1f} ps, hold {timing['hold']:.1f} ps, timing {verdict}")
    return 0 if met else 1


# One row a run; a run with no summary fails the table
def table(paths):
    status = 0
    print(f"{'Run':20} {'Cells':>9} {'Area um2':>9} {'Flops':>7} {'Tiles':>6} "
          f"{'Macro bits':>11} {'WNS ps':>8} {'TNS ps':>10} {'Hold ps':>8} {'Time s':>7} "
          f"{'Peak MB':>8}  Target")
    for path in paths:
        run = Path(path).parent.name
        try:
            result = json.loads(Path(path).read_text())
        except (OSError, ValueError):
            print(f"{run:20} not run")
            status = 1
            continue
        target = result.get("target") or f"make synth DESIGN={run}"
        usage = f"{result.get('run_s', '-'):>7} {result.get('peak_mb', '-'):>8}"
        if result.get("untimed"):
            print(f"{run:20} {result['cells']:9} {result['area_um2']:9.0f} {'-':>7} {'-':>6} "
                  f"{'-':>11} {'untimed':>8} {'-':>10} {'-':>8} {usage}  {target}")
            continue
        print(f"{run:20} {result['cells']:9} {result['area_um2']:9.0f} {result['flops']:7} "
              f"{result['macro_tiles']:6} {result['macro_bits']:11} {result['wns']:8.1f} "
              f"{result['tns']:10.1f} {result['hold']:8.1f} {usage}  {target}")
        if result["wns"] < 0 or result["hold"] < 0:
            status = 1
    return status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--design")
    parser.add_argument("--stat", nargs="+", help="Yosys statistics, FILE or FILE:COUNT")
    parser.add_argument("--sta")
    parser.add_argument("--logs", nargs="*", help="flow logs with run time and memory")
    parser.add_argument("--target", default="")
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
