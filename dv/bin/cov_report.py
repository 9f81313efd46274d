#!/usr/bin/env python3
# =============================================================================
# cov_report.py : merged line, branch and cover-point figures
# =============================================================================

import argparse
import glob
import os
import re
import subprocess
import sys


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
def read_points(path):
    """Points of one Verilator coverage data file, as dictionaries."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                sys.exit(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, _, value = item.partition("\x02")
                fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def line_list(text):
    lines = []
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path):
    """Each line: file:first[-last] line|branch reason."""
    rules = []
    if not os.path.exists(path):
        sys.exit(f"{path}: exclusion file is missing")
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            match = re.match(r"^(rtl/\S+\.sv):(\d+)(?:-(\d+))?$", fields[0])
            if not match or len(fields) < 3 or fields[1] not in ("line", "branch"):
                sys.exit(f"{path}:{number}: needs file:first[-last], line or branch, "
                         "and a reason")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            rules.append((match.group(1), first, last, fields[1], fields[2]))
    return rules


def excluded(rules, kind, path, line):
    return any(kind == k and path == f and a <= line <= b for f, a, b, k, _ in rules)


def design_units(root="rtl"):
    """Folders of rtl/ that hold at least one module."""
    units = set()
    for path in glob.glob(os.path.join(root, "*", "*.sv")):
        with open(path, encoding="utf-8", errors="replace") as handle:
            if re.search(r"^\s*module\s", handle.read(), re.MULTILINE):
                units.add(path.split(os.sep)[1])
    if not units:
        sys.exit(f"coverage: no module found under {root}/")
    return sorted(units)


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Merge and check coverage.")
    parser.add_argument("--data", required=True, help="folder of per-run data files")
    parser.add_argument("--merged", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    args = parser.parse_args()

    files = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    files = [f for f in files if os.path.getsize(f) > 0]
    if not files:
        print(f"coverage: no data files in {args.data}; run make test first")
        return 1
    subprocess.run(["verilator_coverage", "--write", args.merged] + files, check=True,
                   stdout=subprocess.DEVNULL)

    root = os.getcwd()

    def source(point):
        return os.path.relpath(os.path.normpath(os.path.join(root, point.get("f", ""))), root)

    def cover_key(point):
        path = source(point)
        return (path if path.startswith("dv/") else "rtl", point.get("o", ""))

    # Tests that hit each copy of a cover point, from the names of the data files
    hit_by = {}
    for path in files:
        test = os.path.basename(path).split(".")[0]
        for point in read_points(path):
            if point.get("t") == "user" and point["count"] > 0:
                hit_by.setdefault(cover_key(point), set()).add(test)

    rules = read_exclusions(args.exclusions)
    lines = {}
    branches = {}
    covers = {}
    for point in read_points(args.merged):
        path = source(point)
        kind = point.get("t", "")
        count = point["count"]
        if kind == "user":
            key = cover_key(point)
            covers[key] = covers.get(key, 0) + count
            continue
        if not path.startswith("rtl/"):
            continue
        if kind == "line":
            for number in line_list(point.get("S", point.get("l", ""))):
                if excluded(rules, "line", path, number):
                    continue
                key = (path, number)
                lines[key] = max(lines.get(key, 0), count)
        elif kind == "branch":
            number = int(point.get("l", "0"))
            if excluded(rules, "branch", path, number):
                continue
            key = (path, number, point.get("n", ""), point.get("o", ""))
            branches[key] = max(branches.get(key, 0), count)

    # Per unit, by the rtl/ folder of each file. A folder that holds a module
    # must have counters in some run, or its figures would silently be left out.
    units = sorted({k[0].split("/")[1] for k in list(lines) + list(branches)})
    unmeasured = [u for u in design_units() if u not in units]
    for path, _, _, _, _ in rules:
        unit = path.split("/")[1]
        if unit not in units and unit not in unmeasured:
            unmeasured.append(unit)

    def figure(table, unit=None):
        keys = [k for k in table if unit is None or k[0].split("/")[1] == unit]
        hit = sum(1 for k in keys if table[k] > 0)
        return hit, len(keys), 100.0 * hit / len(keys) if keys else 100.0

    out = []
    out.append(f"{'unit':<10} {'lines':>17} {'branches':>17}")
    for unit in units:
        lh, lt, lp = figure(lines, unit)
        bh, bt, bp = figure(branches, unit)
        out.append(f"{unit:<10} {lh:>6}/{lt:<6} {lp:5.1f}% {bh:>6}/{bt:<6} {bp:5.1f}%")
    lh, lt, lp = figure(lines)
    bh, bt, bp = figure(branches)
    out.append(f"{'design':<10} {lh:>6}/{lt:<6} {lp:5.1f}% {bh:>6}/{bt:<6} {bp:5.1f}%")
    for unit in sorted(unmeasured):
        out.append(f"{unit:<10} not measured, no run carries its counters")
    out.append("")

    # Cover points of the test plan live in dv/, those of the RTL are listed
    # only. A point written in a unit bench and at the top level is hit when
    # either copy is.
    plan = {}
    for (where, name), count in covers.items():
        if where != "rtl":
            plan[name] = plan.get(name, 0) + count
    missed = sorted(name for name, count in plan.items() if count == 0)
    out.append(f"{'cover point':<24} {'hits':>8}  {'file':<36} first tests that hit it")
    for (where, name), count in sorted(covers.items(), key=lambda i: (i[0][1], i[0][0])):
        tests = " ".join(sorted(hit_by.get((where, name), set()))[:3])
        out.append(f"{name:<24} {count:>8}  {where:<36} {tests}")
    out.append("")

    # Uncovered lines and branches, for closing the gaps
    for path, number in sorted(k for k, v in lines.items() if v == 0):
        out.append(f"missed line   {path}:{number}")
    for path, number, column, comment in sorted(k for k, v in branches.items() if v == 0):
        out.append(f"missed branch {path}:{number}:{column} {comment}")

    os.makedirs(os.path.dirname(args.report) or ".", exist_ok=True)
    with open(args.report, "w", encoding="utf-8") as handle:
        handle.write("\n".join(out) + "\n")
    print("\n".join(line for line in out if not line.startswith("missed")))
    print(f"{len(files)} data files, {len(rules)} exclusions, report {args.report}")

    status = 0
    if lp < args.min_line:
        print(f"coverage: lines {lp:.1f}% below {args.min_line:.0f}%")
        status = 1
    if bp < args.min_branch:
        print(f"coverage: branches {bp:.1f}% below {args.min_branch:.0f}%")
        status = 1
    if unmeasured:
        print(f"coverage: units not measured: {' '.join(sorted(unmeasured))}")
        status = 1
    if not plan:
        print("coverage: no cover point of the test plan in the data")
        status = 1
    if missed:
        print(f"coverage: {len(missed)} cover points not hit: {' '.join(missed)}")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
