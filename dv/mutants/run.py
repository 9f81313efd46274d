#!/usr/bin/env python3
# =============================================================================
# run.py : applies mutants to copies of the tree and runs their tests
# =============================================================================

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from draw import read_table, write_table  # noqa: E402

# Compile-time failures in a test log. A simulator that stops on an assertion
# or a watchdog prints none of these.
BUILD_ERROR_RE = re.compile(
    r"(%Error: Exiting due to|%Error-[A-Z]+:|\.(cpp|h|c):\d+:\d+: error:|syntax error|"
    r"I give up|error\(s\) during elaboration|No rule to make target|%Error: 'make -C|"
    r"fatal error: Killed signal)",
    re.MULTILINE)

# A compiler killed for lack of memory, which says nothing of the mutant
OUT_OF_MEMORY_RE = re.compile(r"fatal error: Killed signal", re.MULTILINE)

# Memory a row may take at once, most of it one C++ compile of a large bench
ROW_MEMORY = 3 << 30


# -----------------------------------------------------------------------------
# Copy and mutation
# -----------------------------------------------------------------------------
def copy_tree(root, target, shared=()):
    if os.path.exists(target):
        shutil.rmtree(target)
    shutil.copytree(root, target, symlinks=True,
                    ignore=shutil.ignore_patterns(".git", "build", "__pycache__"))
    # Model outputs do not depend on the RTL, so a row takes them from the
    # build folder of the tree as they are. Times are kept, so their make
    # rules still write them again if the model is newer.
    for folder in shared:
        source = os.path.join(root, folder)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(target, folder), symlinks=True)


def find_line(lines, row):
    """Line number of the row's old text, or None and the reason.

    Edits on other branches move lines, so a row whose recorded line no longer
    holds its old text is looked up by exact match, nearest first, and kept
    only where that text is unique within the file.
    """
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return number, None
    found = sorted((n for n, text in enumerate(lines, 1) if text == row["old"]),
                   key=lambda n: abs(n - number))
    if not found:
        return None, "line gone"
    if len(found) > 1:
        return None, "line ambiguous"
    return found[0], None


def apply(tree, row):
    """Mutate the row's line in the copy. Returns the line used and a status."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return None, "line gone"
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    number, status = find_line(lines, row)
    if status:
        return None, status
    lines[number - 1] = row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return number, None


def run_make(tree, targets, timeout, log_path, settings=()):
    """Run each target in the copy, stopping at the first failure.

    Returns the outcome, the target that failed and the CPU seconds of every
    process below make.
    """
    deadline = time.monotonic() + timeout
    cpu = 0.0
    with open(log_path, "w", encoding="utf-8") as log:
        for target in targets:
            process = subprocess.Popen(["make", "--no-print-directory", *settings, target], cwd=tree,
                                       stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True)
            code, usage = wait_cpu(process, deadline)
            cpu += usage.ru_utime + usage.ru_stime
            if code is None:
                return "timeout", target, cpu
            if code != 0:
                return "failed", target, cpu
    return "passed", None, cpu


def wait_cpu(process, deadline):
    """Exit code (None on a time-out) and the usage of the make process tree."""
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage
        if time.monotonic() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            _, status, usage = os.wait4(process.pid, 0)
            process.returncode = os.waitstatus_to_exitcode(status)
            return None, usage
        time.sleep(0.2)


def classify(outcome, log_path):
    if outcome == "timeout":
        return "timeout"
    if outcome == "passed":
        return "survived"
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    if BUILD_ERROR_RE.search(text):
        return "build error"
    return "killed"


def out_of_memory(log_path):
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        return OUT_OF_MEMORY_RE.search(handle.read()) is not None


def list_lines(path):
    """The lines of a list file without comments and blank lines, none if absent."""
    if not os.path.exists(path):
        return []
    with open(path, encoding="utf-8") as handle:
        lines = (raw.split("#", 1)[0].strip() for raw in handle)
        return [line for line in lines if line]


def read_waivers(path):
    """Waived survivors by id. At most two may be waived, each with a reason."""
    waivers = {}
    for line in list_lines(path):
        fields = line.split(None, 1)
        if len(fields) < 2:
            sys.exit(f"mutants: waiver {fields[0]} needs a reason")
        waivers[fields[0]] = fields[1]
    if len(waivers) > 2:
        sys.exit(f"mutants: {len(waivers)} waivers, at most 2 are allowed")
    return waivers


def read_equivalent(path):
    """Survivors with an equivalence proof: id to (make target, statement)."""
    proofs = {}
    for line in list_lines(path):
        fields = line.split(None, 2)
        if len(fields) < 3:
            sys.exit(f"mutants: equivalence entry {fields[0]} needs a target and a statement")
        proofs[fields[0]] = (fields[1], fields[2])
    return proofs


def run_proof(root, target, timeout, log_path):
    """Run an equivalence proof on the unmutated tree."""
    return run_make(root, [target], timeout, log_path)[0] == "passed"


def read_known(path):
    """Known issues by name, for survivors still waiting for a test."""
    known = {}
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for raw in handle:
                line = raw.strip()
                if line and not line.startswith("#"):
                    fields = line.split(None, 1)
                    known[fields[0]] = fields[1] if len(fields) > 1 else ""
    return known


KILLS_HEADER = """\
# =============================================================================
# kills.txt : test target that killed each mutant in the last run
# =============================================================================
#
# Generated by run.py --update-kills. Each row runs its killing target first,
# then the rest of its targets in table order. A row survives only if all pass.
"""


def read_kills(path):
    kills = {}
    for line in list_lines(path):
        fields = line.split()
        if len(fields) == 2:
            kills[fields[0]] = fields[1]
    return kills


def write_kills(path, kills):
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(KILLS_HEADER)
        for row_id in sorted(kills, key=int):
            handle.write(f"{row_id:<4} {kills[row_id]}\n")


def test_order(row, kills):
    """The row's targets with the one that killed it last time first."""
    targets = row["test"].split()
    first = kills.get(row["id"])
    if first in targets:
        targets.remove(first)
        targets.insert(0, first)
    return targets


def usable_cores():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


def available_memory():
    try:
        with open("/proc/meminfo", encoding="utf-8") as handle:
            for line in handle:
                if line.startswith("MemAvailable:"):
                    return int(line.split()[1]) * 1024
    except OSError:
        pass
    return None


def schedule(rows, units):
    """Rows in start order: by the position of their unit in the unit list,
    which names the slowest units first, then by id."""
    rank = {unit: position for position, unit in enumerate(units or [])}
    return sorted(rows, key=lambda r: (rank.get(r["unit"], len(rank)), int(r["id"])))


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Run mutants against their tests.")
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build-dir", default="build/infra/mutants")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--unit", action="append", help="units to run (default all)")
    parser.add_argument("--id", action="append", help="mutant ids to run")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("MUTANT_JOBS", "0")),
                        help="rows run at once (default one a core)")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--known-failures", default="dv/known_failures.txt")
    parser.add_argument("--equivalent", default="dv/mutants/equivalent.txt")
    parser.add_argument("--kills", default="dv/mutants/kills.txt",
                        help="killing target of each row, read to order its targets")
    parser.add_argument("--update-kills", action="store_true",
                        help="rewrite the kills file instead of leaving the new one in the "
                             "build folder")
    parser.add_argument("--share", action="append", default=[],
                        help="build folder of model outputs that every row copies")
    parser.add_argument("--prune", action="store_true",
                        help="remove rows that do not build or whose line is gone")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    table_path = os.path.join(root, args.table)
    if not os.path.exists(table_path):
        print(f"mutants: no table at {args.table}")
        print("0 killed, 0 survived, 1 not run")
        return 1
    rows = read_table(table_path)
    chosen = [r for r in rows
              if (not args.unit or r["unit"] in args.unit) and (not args.id or r["id"] in args.id)]
    if not chosen:
        print("mutants: no row matches")
        print("0 killed, 0 survived, 1 not run")
        return 1

    # One row a core, as far as the free memory allows, each compiling with
    # its share of the cores
    cores = usable_cores()
    memory = available_memory()
    jobs = args.jobs if args.jobs > 0 else cores
    if args.jobs <= 0 and memory is not None:
        jobs = max(1, min(jobs, memory // ROW_MEMORY))
    # Mutant builds leave out the coverage counters, which no kill depends on
    # and which make up most of the C++ of the larger benches. A row builds
    # each bench once and needs one failing case, so the benches are built
    # without optimization and their case loops stop at the first failure.
    settings = [f"SIM_JOBS={max(1, cores // jobs)}", "SIM_COVFLAGS=", "UNIT_COPT=-O0",
                "STOP_AT_FAIL=1"]
    # Rows run side by side, so the model scripts keep to one thread each
    os.environ.setdefault("OMP_NUM_THREADS", "1")
    os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
    print(f"mutants: {len(chosen)} rows, {jobs} at a time on {cores} cores", flush=True)

    build = os.path.abspath(args.build_dir)
    os.makedirs(build, exist_ok=True)
    waivers = read_waivers(os.path.join(root, args.waivers))
    known = read_known(os.path.join(root, args.known_failures))
    proofs = read_equivalent(os.path.join(root, args.equivalent))
    kills_path = os.path.join(root, args.kills)
    kills = read_kills(kills_path)

    def run_row(row):
        tree = os.path.join(build, f"m{row['id']}", "tree")
        log_path = os.path.join(build, f"m{row['id']}", "test.log")
        copy_tree(root, tree, args.share)
        number, status = apply(tree, row)
        start = time.monotonic()
        failed, cpu = None, 0.0

        # A row with an equivalence proof runs its tests only if the proof fails
        if status is None and row["id"] in proofs:
            proof_log = os.path.join(build, f"m{row['id']}", "proof.log")
            if run_proof(root, proofs[row["id"]][0], args.timeout, proof_log):
                status = "equivalent"

        if status is None:
            targets = test_order(row, kills)
            outcome, failed, cpu = run_make(tree, targets, args.timeout, log_path, settings)
            status = classify(outcome, log_path)
            if status == "build error" and out_of_memory(log_path):
                shutil.rmtree(os.path.join(tree, "build"), ignore_errors=True)
                outcome, failed, more = run_make(tree, targets, args.timeout, log_path, settings)
                status = classify(outcome, log_path)
                cpu += more
        shutil.rmtree(os.path.join(tree, "build"), ignore_errors=True)
        return row, status, number, time.monotonic() - start, cpu, failed

    results = {}
    times = {}
    cpu_of = {}
    started = time.monotonic()
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_row, row) for row in schedule(chosen, args.unit)]
        for future in as_completed(futures):
            row, status, number, seconds, cpu, failed = future.result()
            if status == "survived" and row["id"] in waivers:
                status = "waived"
            elif status == "survived" and f"mutant-{row['id']}" in known:
                status = "known"
            results[row["id"]] = status
            times[row["id"]] = seconds
            cpu_of[row["id"]] = cpu
            if status == "killed":
                kills[row["id"]] = failed
            else:
                kills.pop(row["id"], None)
            print(f"{row['id']:>4} {row['unit']:<7} {row['file']}:{row['line']:<5} "
                  f"{status:<12} {seconds:6.1f} s {cpu:6.1f} s cpu  {failed or row['test']}",
                  flush=True)
            if number is not None and number != int(row["line"]):
                print(f"       old text found at line {number}")
            if status in ("line gone", "line ambiguous"):
                print(f"       {status}: the old text is not found once in {row['file']}")
            if status == "waived":
                print(f"       waived: {waivers[row['id']]}")
            elif status == "equivalent":
                print(f"       proved by {proofs[row['id']][0]}: {proofs[row['id']][1]}")
            elif status == "known":
                print(f"       known issue: {known['mutant-' + row['id']]}")

    with open(os.path.join(build, "results.tsv"), "w", encoding="utf-8") as handle:
        for row in chosen:
            handle.write(f"{row['id']}\t{row['unit']}\t{results[row['id']]}\t"
                         f"{times[row['id']]:.0f}\t{cpu_of[row['id']]:.0f}\n")
    write_kills(kills_path if args.update_kills else os.path.join(build, "kills.txt"), kills)

    if args.prune:
        gone = {i for i, s in results.items() if s in ("build error", "line gone")}
        if gone:
            write_table(table_path, [r for r in rows if r["id"] not in gone])
            print(f"mutants: removed rows {' '.join(sorted(gone, key=int))}")

    killed = sum(1 for s in results.values() if s == "killed")
    equivalent = sum(1 for s in results.values() if s == "equivalent")
    waived = sum(1 for s in results.values() if s == "waived")
    listed = sum(1 for s in results.values() if s == "known")
    survived = sum(1 for s in results.values() if s == "survived")
    other = len(results) - killed - equivalent - waived - listed - survived
    print(f"{killed} killed, {equivalent} proved equivalent, {waived} waived, "
          f"{listed} known survivors, {survived} survived, {other} not run, "
          f"{time.monotonic() - started:.0f} s, {sum(cpu_of.values()):.0f} s of CPU time")
    return 0 if killed + equivalent + waived + listed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
