#!/usr/bin/env python3
# =============================================================================
# xcheck.py : reset X check of a gate netlist in Icarus
# =============================================================================

import argparse
import random
import re
import subprocess
import sys
from pathlib import Path

import cell_inline

PORT_RE = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([\w$\\]+)\s*[;,]?")

# Outputs that carry handshakes, responses, state and status
CONTROL_RE = re.compile(r"(valid|ready|last|resp|irq|intr|busy|done|start|_en$|_en\b|"
                        r"accept|drop|take|free|sel|state|ok|err)", re.I)

RESET_CYCLES = 16
CHECK_CYCLES = 64


class CheckError(Exception):
    pass


# Top module ports of a flat or hierarchical netlist, read line by line so
# that a full-size netlist is never held whole
def read_ports(netlist, top):
    header = re.compile(rf"^module\s+{re.escape(top)}\s*\(")
    ports = []
    found = False
    with open(netlist) as text:
        for line in text:
            if not found:
                found = bool(header.match(line))
                continue
            if line.startswith("endmodule"):
                break
            port = PORT_RE.match(line)
            if port:
                direction, msb, lsb, name = port.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports.append((direction, name, width))
    if not found:
        raise CheckError(f"no module {top} in {netlist}")
    if not ports:
        raise CheckError(f"no ports in module {top}")
    return ports


def is_control(name, width):
    return width == 1 or bool(CONTROL_RE.search(name))


# Inputs are held at zero except the clock and reset, so that no request
# enters; the check is on what the reset alone makes known.
def write_bench(path, top, ports, seed):
    rng = random.Random(seed)
    inputs = [(name, width) for direction, name, width in ports if direction == "input"]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    names = {name for name, _ in inputs}
    for required in ("i_clk", "i_rst_n"):
        if required not in names:
            raise CheckError(f"{top} has no port {required}")
    control = [(name, width) for name, width in outputs if is_control(name, width)]
    if not control:
        raise CheckError(f"{top} has no control output")

    lines = ["`timescale 1ns/1ps", "module cpd_xcheck_tb;"]
    for name, width in inputs + outputs:
        lines.append(f"  wire [{width - 1}:0] {name};" if name not in ("i_clk", "i_rst_n")
                     else f"  reg {name};")
    for name, width in inputs:
        if name not in ("i_clk", "i_rst_n"):
            lines.append(f"  assign {name} = {width}'d0;")
    lines.append(f"  {top} u_dut (")
    lines.append(",\n".join(f"    .{name}({name})" for _, name, _ in ports))
    lines.append("  );")
    lines += [
        "  integer cycle;",
        "  integer fails;",
        "  initial begin",
        "    i_clk = 1'b0;",
        "    forever #1.5 i_clk = ~i_clk;",
        "  end",
        "  initial begin",
        "    fails = 0;",
        "    i_rst_n = 1'b0;",
        f"    repeat ({RESET_CYCLES + rng.randrange(4)}) @(posedge i_clk);",
        "    #0.5 i_rst_n = 1'b1;",
        f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin",
        "      @(negedge i_clk);",
    ]
    for name, width in control:
        lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append(f"        if (fails < 20) $display(\"XCHECK X on {name} cycle %0d: %b\", cycle, {name});")
        lines.append("        fails = fails + 1;")
        lines.append("      end")
    lines += [
        "    end",
        f"    $display(\"XCHECK {top}: {len(control)} control outputs, %0d X samples\", fails);",
        "    if (fails == 0) $display(\"TEST PASSED\");",
        "    else $display(\"TEST FAILED\");",
        "    $finish;",
        "  end",
        "endmodule",
    ]
    Path(path).write_text("\n".join(lines) + "\n")
    return control


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--cells", nargs="+", required=True)
    parser.add_argument("--models", nargs="*", default=[])
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    try:
        ports = read_ports(args.netlist, args.top)
        control = write_bench(out / "cpd_xcheck_tb.v", args.top, ports, args.seed)
    except (OSError, CheckError) as error:
        print(f"xcheck: {error}", file=sys.stderr)
        return 1
    (out / "control.txt").write_text("\n".join(f"{name} {width}" for name, width in control) + "\n")

    # Cells are rewritten as table primitives before Icarus reads the
    # netlist. Icarus took 10.8 kB a cell for the cell modules and 3.6 kB for
    # the tables, which is what lets the full cpd_top netlist fit in memory.
    netlist = out / "netlist_cells.v"
    cells, _ = cell_inline.read_library(args.cells)
    rewriter = cell_inline.Rewriter(cells)
    try:
        rewriter.run(args.netlist, netlist)
    except (OSError, cell_inline.InlineError) as error:
        print(f"xcheck: {error}", file=sys.stderr)
        return 1

    build = ["iverilog", "-g2012", "-gno-specify", "-DSYNTHESIS", "-o", str(out / "xcheck.vvp"),
             "-s", "cpd_xcheck_tb", str(out / "cpd_xcheck_tb.v"), str(netlist),
             *args.cells, *args.models]
    result = subprocess.run(build, capture_output=True, text=True)
    (out / "build.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        print(f"xcheck: iverilog failed, see {out / 'build.log'}", file=sys.stderr)
        print(result.stderr[-2000:], file=sys.stderr)
        return 1
    result = subprocess.run(["vvp", "-n", str(out / "xcheck.vvp")], capture_output=True, text=True)
    (out / "sim.log").write_text(result.stdout + result.stderr)
    report = [line for line in result.stdout.splitlines() if line.startswith(("XCHECK", "TEST"))]
    print("\n".join(report))
    passed = result.returncode == 0 and "TEST PASSED" in report
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
