#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : per-layout figures from the flow's reports
# =============================================================================

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIGURE_RE = {
    "cells": re.compile(r"^cells (\d+)$"),
    "macros": re.compile(r"^macros (\d+)$"),
    "area": re.compile(r"^area_um2 ([0-9.]+)$"),
    "utilization": re.compile(r"^utilization ([0-9.]+)$"),
    "unrouted": re.compile(r"^unrouted (\d+)$"),
}
SLACK_RE = re.compile(r"^(setup|hold) (\w+) (-?[0-9.]+)$")
ELAPSED_RE = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec")


class ReportError(Exception):
    pass


def read_figures(path):
    if not path.is_file():
        raise ReportError(f"missing {path.name}")
    figures = {}
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        slack = SLACK_RE.match(line)
        if slack:
            figures[f"{slack.group(1)}_{slack.group(2)}"] = float(slack.group(3))
            continue
        for key, pattern in FIGURE_RE.items():
            match = pattern.match(line)
            if match:
                figures[key] = float(match.group(1))
                break
        else:
            raise ReportError(f"unparsed line in {path.name}: {line}")
    wanted = list(FIGURE_RE) + [f"{kind}_{corner}" for kind in ("setup", "hold") for corner in CORNERS]
    missing = [key for key in wanted if key not in figures]
    if missing:
        raise ReportError(f"{path.name} lacks {', '.join(missing)}")
    return figures


# The router writes one entry per violation
def count_drc(path):
    if not path.is_file():
        raise ReportError(f"missing {path.name}")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type"))


def run_minutes(log_dir):
    total = 0.0
    logs = sorted(log_dir.glob("[1-6]_*.log"))
    if not any(log.name.startswith("6_report") for log in logs):
        raise ReportError("no final report log")
    for log in logs:
        for match in ELAPSED_RE.finditer(log.read_text(errors="replace")):
            hours, minutes, seconds = match.groups()
            total += int(hours or 0) * 60 + int(minutes) + float(seconds) / 60
    return total


def layout_row(work):
    name = work.name
    reports = work / "reports" / "asap7" / name / "base"
    figures = read_figures(reports / "6_pnr_figures.rpt")
    figures["drc"] = count_drc(reports / "5_route_drc.rpt")
    figures["minutes"] = run_minutes(work / "logs" / "asap7" / name / "base")
    return figures


def main(paths):
    status = 0
    print(f"{'Layout':18} {'Cells':>7} {'Macros':>6} {'Area um2':>9} {'Util':>5} "
          f"{'WNS WC':>7} {'WHS WC':>7} {'WNS BC':>7} {'WHS BC':>7} {'Unrouted':>8} "
          f"{'DRC':>5} {'Minutes':>7}")
    for path in paths:
        work = Path(path)
        try:
            row = layout_row(work)
        except (OSError, ReportError) as error:
            print(f"{work.name:18} FAILED: {error}")
            status = 1
            continue
        print(f"{work.name:18} {row['cells']:7.0f} {row['macros']:6.0f} {row['area']:9.0f} "
              f"{row['utilization']:5.2f} {row['setup_WC']:7.1f} {row['hold_WC']:7.1f} "
              f"{row['setup_BC']:7.1f} {row['hold_BC']:7.1f} {row['unrouted']:8.0f} "
              f"{row['drc']:5d} {row['minutes']:7.1f}")
        slacks = [row[f"{kind}_{corner}"] for kind in ("setup", "hold") for corner in CORNERS]
        if min(slacks) < 0 or row["unrouted"] > 0 or row["drc"] > 0:
            status = 1
    return status


if __name__ == "__main__":
    if len(sys.argv) < 2:
        print("usage: pnr_report.py LAYOUT_DIR...", file=sys.stderr)
        sys.exit(2)
    sys.exit(main(sys.argv[1:]))
