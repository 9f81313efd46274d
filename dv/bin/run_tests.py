#!/usr/bin/env python3
# =============================================================================
# run_tests.py : runs make test targets with a time limit
# =============================================================================

import argparse
import os
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed


# -----------------------------------------------------------------------------
# Known failures
# -----------------------------------------------------------------------------
def read_known_failures(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 1)
            if len(fields) < 2:
                sys.exit(f"{path}:{number}: a known failure needs a reason")
            known[fields[0]] = fields[1].strip()
    return known


# -----------------------------------------------------------------------------
# One target
# -----------------------------------------------------------------------------
def run_target(target, timeout, log_dir):
    log_path = os.path.join(log_dir, f"{target}.log")
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        # Each target gets its own process group so that a time-out can end
        # the simulator below make as well as make itself.
        process = subprocess.Popen(
            [os.environ.get("MAKE", "make"), "--no-print-directory", target],
            stdout=log,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        # The child is reaped here with wait4, whose usage figures include
        # every process below make, to give the CPU time of the target.
        deadline = start + timeout
        status = None
        while status is None:
            pid, code, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(code)
                status = "pass" if code == 0 else f"exit {code}"
            elif time.monotonic() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                pid, code, usage = os.wait4(process.pid, 0)
                status = f"time-out after {timeout} s"
            else:
                time.sleep(0.2)
        process.returncode = code
    cpu = usage.ru_utime + usage.ru_stime
    return target, status, time.monotonic() - start, cpu, log_path


def read_times(path):
    times = {}
    if not path or not os.path.exists(path):
        return times
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            try:
                times[fields[0]] = float(fields[1])
            except (IndexError, ValueError):
                sys.exit(f"{path}:{number}: expected a target and its CPU seconds")
    return times


def estimate(target, times, owner):
    if target in times:
        return times[target]
    fragment = owner.get(target)
    peers = sorted(v for t, v in times.items() if owner.get(t) == fragment) or \
        sorted(times.values()) or [0.0]
    return peers[len(peers) // 2]


TIMES_HEADER = """\
# =============================================================================
# test_times.txt : CPU seconds of each test target, longest first
# =============================================================================
#
# The test runner starts the longest groups first from these figures. A run
# writes its own figures to times.txt in its log folder, to replace these.
"""


def write_times(path, cpu_of):
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(TIMES_HEADER)
        for target, cpu in sorted(cpu_of.items(), key=lambda item: (-item[1], item[0])):
            handle.write(f"{target:<40} {cpu:8.1f}\n")


def run_group(group, timeout, log_dir):
    return [run_target(t, timeout, log_dir) for t in group]


def fragment_of(mk_dir="mk"):
    """The make fragment that adds each test target to TESTS."""
    owner = {}
    for name in sorted(os.listdir(mk_dir)):
        if not name.endswith(".mk"):
            continue
        result = subprocess.run(
            [os.environ.get("MAKE", "make"), "-s", "--no-print-directory", "-f",
             os.path.join(mk_dir, name), "--eval", "_tests: ; @echo $(TESTS)", "_tests"],
            capture_output=True, text=True, check=True)
        for target in result.stdout.split():
            owner[target] = name
    return owner


def family(target, owner):
    # Targets of one fragment share a build folder, so they run in turn. Top
    # scenarios lock their shared simulator build and may run side by side.
    fragment = owner.get(target, target)
    return target if fragment == "top.mk" else fragment


def tail(path, lines=15):
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.readlines()[-lines:]


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Run make test targets.")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--known-failures", default="dv/known_failures.txt")
    parser.add_argument("--log-dir", default="build/infra/tests")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("TEST_JOBS", "1")))
    parser.add_argument("--first", default="",
                        help="targets started ahead of the others, longest first")
    parser.add_argument("--times", default="",
                        help="CPU seconds of each target in an earlier run, to start the "
                             "longest groups first")
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()

    targets = list(dict.fromkeys(args.targets))
    if not targets:
        print("no test targets in TESTS")
        print("0 passed, 0 failed")
        return 1

    known = read_known_failures(args.known_failures)
    os.makedirs(args.log_dir, exist_ok=True)

    # Targets run side by side, so the NumPy of the models and reference
    # scripts keeps to one thread each instead of one a core
    os.environ.setdefault("OMP_NUM_THREADS", "1")
    os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

    passed = []
    failed = []
    expected = []
    unexpected_pass = []

    owner = fragment_of()
    groups = {}
    for target in targets:
        groups.setdefault(family(target, owner), []).append(target)

    # Long targets start first, so that they do not set the end of the run.
    # After the named ones, groups go by their CPU time in an earlier run. A
    # target missing from that list counts as the median of its fragment.
    first = [t for t in args.first.split() if t in targets]
    times = read_times(args.times)
    ordered = sorted(groups.values(),
                     key=lambda g: (min((first.index(t) for t in g if t in first),
                                        default=len(first)),
                                    -sum(estimate(t, times, owner) for t in g)))

    cpu_of = {}
    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_group, g, args.timeout, args.log_dir) for g in ordered]
        results = (r for future in as_completed(futures) for r in future.result())
        for target, status, seconds, cpu, log_path in results:
            cpu_of[target] = cpu
            ok = status == "pass"
            if target in known:
                if ok:
                    unexpected_pass.append(target)
                    print(f"XPASS {target:<32} {seconds:7.1f} s {cpu:7.1f} s cpu  listed as a known failure")
                else:
                    expected.append(target)
                    print(f"XFAIL {target:<32} {seconds:7.1f} s {cpu:7.1f} s cpu  {status}: {known[target]}")
            elif ok:
                passed.append(target)
                print(f"PASS  {target:<32} {seconds:7.1f} s {cpu:7.1f} s cpu")
            else:
                failed.append(target)
                print(f"FAIL  {target:<32} {seconds:7.1f} s {cpu:7.1f} s cpu  {status}, log {log_path}")
                for line in tail(log_path):
                    print(f"      | {line.rstrip()}")
            sys.stdout.flush()

    if unexpected_pass:
        print(f"known failures that now pass: {' '.join(sorted(unexpected_pass))}")
    if expected:
        print(f"{len(expected)} expected failures: {' '.join(sorted(expected))}")
    write_times(os.path.join(args.log_dir, "times.txt"), cpu_of)
    print(f"run time {time.monotonic() - start:.0f} s with {max(1, args.jobs)} jobs, "
          f"{sum(cpu_of.values()):.0f} s of CPU time")
    print(f"{len(passed) + len(unexpected_pass)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
