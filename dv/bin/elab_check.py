#!/usr/bin/env python3
# =============================================================================
# elab_check.py : strict reading of the Yosys elaboration check
# =============================================================================

import argparse
import re
import sys

CONST_RE = re.compile(r"^\s*connect \\A (\d+)'([01xz-]+)\s*$")
CELL_RE = re.compile(r"^\s*cell (\S+) (\S+)\s*$")
Y_RE = re.compile(r"^\s*connect \\Y (.+?)\s*$")


# -----------------------------------------------------------------------------
# Waivers
# -----------------------------------------------------------------------------
def read_waivers(path):
    waivers = []
    try:
        handle = open(path, encoding="utf-8")
    except FileNotFoundError:
        return waivers
    with handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            if " :: " not in line:
                sys.exit(f"{path}:{number}: a waiver is '<regex> :: <reason>'")
            pattern, reason = line.split(" :: ", 1)
            if not reason.strip():
                sys.exit(f"{path}:{number}: a waiver needs a reason")
            waivers.append((re.compile(pattern.strip()), reason.strip(), [0]))
    return waivers


def waived(text, waivers):
    for pattern, _, uses in waivers:
        if pattern.search(text):
            uses[0] += 1
            return True
    return False


# -----------------------------------------------------------------------------
# Yosys log
# -----------------------------------------------------------------------------
def read_log(path):
    with open(path, encoding="utf-8", errors="replace") as handle:
        lines = handle.read().splitlines()

    problems = []
    unparsed = []
    outside = []
    reported = None
    sections = 0
    in_check = False
    block = None

    for line in lines:
        if re.match(r"^\d+(\.\d+)*\. Executing CHECK pass", line):
            sections += 1
            in_check = True
            continue
        if in_check:
            found = re.match(r"^Found and reported (\d+) problems\.$", line)
            if found:
                reported = int(found.group(1))
                in_check = False
                if block:
                    problems.append(block)
                block = None
            elif re.match(r"^Checking module \S+\.\.\.$", line) or not line.strip():
                continue
            elif line.startswith("Warning: "):
                if block:
                    problems.append(block)
                block = line[len("Warning: "):]
            elif line.startswith(" ") and block is not None:
                block += " | " + line.strip()
            else:
                unparsed.append(line)
        elif line.startswith("Warning: ") or line.startswith("ERROR") or "Error" in line.split(":")[0]:
            outside.append(line)

    complete = any(line.startswith("End of script.") for line in lines)
    stats = any("Printing statistics" in line for line in lines)
    return problems, unparsed, outside, reported, sections, complete and stats


# -----------------------------------------------------------------------------
# Undriven nets from the RTLIL
# -----------------------------------------------------------------------------
def read_undriven(path):
    # The slang frontend drives a variable without a driver with x through a
    # $buf cell, which the check pass does not report.
    undriven = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        cell_type = None
        x_input = False
        for line in handle:
            cell = CELL_RE.match(line)
            if cell:
                cell_type = cell.group(1)
                x_input = False
                continue
            if line.strip() == "end":
                cell_type = None
                continue
            if cell_type in ("$buf", "$pos"):
                const = CONST_RE.match(line)
                if const and set(const.group(2)) <= set("xz"):
                    x_input = True
                target = Y_RE.match(line)
                if target and x_input:
                    undriven.append(f"undriven net {target.group(1)}")
    return undriven


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Check the Yosys elaboration log.")
    parser.add_argument("--log", required=True)
    parser.add_argument("--rtlil", required=True)
    parser.add_argument("--waivers", required=True)
    args = parser.parse_args()

    waivers = read_waivers(args.waivers)
    problems, unparsed, outside, reported, sections, complete = read_log(args.log)
    undriven = read_undriven(args.rtlil)
    failures = []

    if sections != 1 or reported is None:
        failures.append(f"expected one check section with a problem count, found {sections}")
    elif reported != len(problems):
        failures.append(f"check reported {reported} problems, {len(problems)} parsed")
    if not complete:
        failures.append("the Yosys script did not run to its end")
    failures += [f"unparsed check line: {line}" for line in unparsed]
    failures += [f"check: {text}" for text in problems if not waived(text, waivers)]
    failures += [f"log: {text}" for text in outside if not waived(text, waivers)]
    failures += [text for text in undriven if not waived(text, waivers)]

    for pattern, reason, uses in waivers:
        if uses[0]:
            print(f"waived {uses[0]}x {pattern.pattern}: {reason}")
    for text in failures:
        print(f"ELAB FAIL {text}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
