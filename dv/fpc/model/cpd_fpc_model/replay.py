# ==============================================================================
# replay.py : replays a run trace and compares the observed outputs
# ==============================================================================

import argparse
import sys
import time

from . import regs
from .top import Model, ModelError
from .trace import (TraceError, format_beat, format_drive, format_irq, format_read,
                    read_outputs, read_run_trace)

SHOWN = 10


# -----------------------------------------------------------------------------
# Comparisons
# -----------------------------------------------------------------------------
def compare_rows(kind, expected, observed, show):
    mismatches = []
    for index in range(max(len(expected), len(observed))):
        want = expected[index] if index < len(expected) else None
        got = observed[index] if index < len(observed) else None
        if want != got:
            cycle = (want or got)[0]
            mismatches.append((cycle, show(want), show(got)))
    return [(kind, *row) for row in mismatches]


def observed_levels(irqs):
    levels = [(0, 0)]
    for cycle, level in irqs:
        if level != levels[-1][1]:
            levels.append((cycle, level))
    return levels


def compare_irq(segments, observed, end):
    """Check o_irq at every cycle where the model knows its level."""
    expected = [(0, 0)] + list(segments)
    actual = observed_levels(observed)
    cuts = sorted({cycle for cycle, _ in expected} | {cycle for cycle, _ in actual})
    mismatches = []
    want_index = got_index = 0
    for cycle in cuts:
        if cycle > end:
            break
        while want_index + 1 < len(expected) and expected[want_index + 1][0] <= cycle:
            want_index += 1
        while got_index + 1 < len(actual) and actual[got_index + 1][0] <= cycle:
            got_index += 1
        want = expected[want_index][1]
        got = actual[got_index][1]
        if want is not None and want != got:
            if not mismatches or mismatches[-1][1] != cycle:
                mismatches.append(("I", cycle, format_irq(cycle, want), format_irq(cycle, got)))
    return mismatches


def compare_reads(model, observed):
    mismatches = []
    seen = set()
    for address, data, resp in observed:
        seen.add(address & 0xFFC)
        value, want_resp, known, high = model.read(address)
        good = resp == want_resp and (data & known) == (value & known) and (
            high == value or value <= data <= high)
        if not good:
            want = format_read(address, value, want_resp)
            if known != 0xFFFFFFFF:
                want += f" (bits {known:08x})"
            if high != value:
                want += f" (up to {high:08x})"
            mismatches.append(("Q", model.end_cycle, want, format_read(address, data, resp)))
    for address in regs.END_READS:
        if address not in seen:
            mismatches.append(("Q", model.end_cycle, format_read(address, *model.read(address)[:2]),
                               "no read"))
    return mismatches


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def replay(trace_path, observed_path, expected_path=None, out=sys.stdout):
    """Run the model on a trace and compare. Returns the list of mismatches."""
    start = time.monotonic()
    model = Model()
    expected = model.run(read_run_trace(trace_path))
    elapsed = time.monotonic() - start
    if expected_path:
        with open(expected_path, "w", encoding="ascii") as handle:
            for line in expected.lines():
                handle.write(line + "\n")
    observed = read_outputs(observed_path)

    def drive(row):
        return None if row is None else format_drive("F", *row)

    def offload(row):
        return None if row is None else format_drive("O", *row)

    def beat(row):
        return None if row is None else format_beat(*row)

    mismatches = compare_rows("F", expected.drives, observed.drives, drive)
    mismatches += compare_rows("O", expected.offloads, observed.offloads, offload)
    mismatches += compare_rows("B", expected.beats, observed.beats, beat)
    mismatches += compare_irq(model.irq_segments, observed.irqs, model.end_cycle)
    mismatches += compare_reads(model, observed.reads)

    records = sum(1 for _, _, last in expected.beats if last)
    print(f"replay: {model.ticks} ticks, {len(expected.drives)} drive words, "
          f"{len(expected.offloads)} offload words, {records} records, "
          f"{len(observed.reads)} reads, {len(mismatches)} mismatches, "
          f"model {elapsed:.1f} s", file=out)
    for kind in "FOBIQ":
        shown = [row for row in mismatches if row[0] == kind][:SHOWN]
        for _, cycle, want, got in shown:
            print(f"  {kind} cycle {cycle}: expected '{want}', actual '{got}'", file=out)
    return mismatches


def main(argv=None):
    parser = argparse.ArgumentParser(description="Replay a controller run trace through the model")
    parser.add_argument("--trace", required=True)
    parser.add_argument("--observed", required=True)
    parser.add_argument("--expected", help="write the model's output lines here")
    args = parser.parse_args(argv)
    try:
        mismatches = replay(args.trace, args.observed, args.expected)
    except (OSError, TraceError, ModelError) as error:
        print(f"replay: error: {error}", file=sys.stderr)
        return 2
    return 1 if mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
