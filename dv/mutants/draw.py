#!/usr/bin/env python3
# =============================================================================
# draw.py : draws RTL lines and their faults for the mutant table
# =============================================================================

import argparse
import hashlib
import os
import re
import subprocess
import sys

UNITS = ("ingest", "track", "chest", "cwbuf", "inner", "outer", "dec", "ctl", "top", "fpc")
COLUMNS = ("id", "unit", "file", "line", "old", "new", "test")
HEADER = (
    "# Mutant table. Every row is a deliberate test bug: run.py applies it to a\n"
    "# copy of the tree in the build folder, never to the product, and expects\n"
    "# the named test target to fail. Rows are only added by later draws, and a\n"
    "# row leaves only if it does not build or its line is gone.\n"
)

# Lines that belong to control: state machines, handshakes and counters
CONTROL_RE = re.compile(
    r"(state|_st\b|valid|ready|busy|done|start|count|cnt|ptr|_en\b|_en_|enable|"
    r"full|empty|last|first|req|ack|grant|flag|abort|drop|free|hold|stall)", re.IGNORECASE)

SKIP_RE = re.compile(
    r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|"
    r"logic|wire|reg|bit|int|genvar|function|endfunction|task|endtask|assert|assume|"
    r"cover|a_\w+\s*:|c_\w+\s*:|\.|\)|begin|end\b|else\s*$|default:\s*$|for\s*\(|"
    r"[A-Z][A-Z0-9_]*\s*=.*,\s*$)")

# Reset conditions fail every test at once, and table entries only renumber
RESET_RE = re.compile(r"\bi_rst_n\b")
TABLE_RE = re.compile(r"^\s*\d+'[dhb][0-9a-fA-F_]+\s*:")


# -----------------------------------------------------------------------------
# Fault operators, tried in a fixed order from a per-line offset
# -----------------------------------------------------------------------------
def op_invert(line):
    found = re.search(r"\bif \((.*)\)( begin)?\s*$", line)
    if found:
        return line[:found.start(1)] + "!(" + found.group(1) + ")" + line[found.end(1):]
    return None


def op_eq(line):
    if re.search(r"[^=!<>]==[^=]", line):
        return re.sub(r"([^=!<>])==([^=])", r"\1!=\2", line, count=1)
    return None


def op_lt(line):
    code = line.split("//")[0]
    found = re.search(r"[^<\s]\s*<\s*[^<=]", code)
    if found and not re.search(r"<=", code[:found.end()]):
        index = code.index("<", found.start())
        return line[:index] + "<=" + line[index + 1:]
    return None


def op_plus(line):
    code = line.split("//")[0]
    for found in re.finditer(r"[^+]\+(?![+:=])", code):
        index = found.start() + 1
        # A sum inside a cast width changes the width, not the value
        if re.match(r"\+\s*\w+\s*\)'", code[index:]):
            continue
        return line[:index] + "-" + line[index + 1:]
    return None


def op_constant(line):
    code = line.split("//")[0]
    sized = re.search(r"(\d+)'d(\d+)", code)
    if sized:
        width, value = int(sized.group(1)), int(sized.group(2))
        new = value + 1 if value + 1 < (1 << width) else value - 1
        return line[:sized.start()] + f"{width}'d{new}" + line[sized.end():]
    bare = [m for m in re.finditer(r"(?<![\w'\[:])(\d+)(?![\w'\]:])", code)
            if "[" not in code[:m.start()] or "]" in code[:m.start()]]
    if bare and re.search(r"(==|!=|<|>|\+|-|=)", code):
        found = bare[-1]
        return line[:found.start()] + str(int(found.group(1)) + 1) + line[found.end():]
    return None


ENABLE_RE = re.compile(r"(_en($|_)|valid|ready|_we($|_)|start)")


def op_stuck(line):
    found = re.match(r"^(\s*assign\s+(\w+)\s*=\s*)(.+);", line)
    if found and ENABLE_RE.search(found.group(2)):
        return found.group(1) + "1'b1;" + line[found.end():]
    found = re.search(r"\bif \((\w+)\)", line)
    if found and ENABLE_RE.search(found.group(1)):
        return line[:found.start(1)] + "1'b1" + line[found.end(1):]
    return None


def op_swap(line):
    found = re.search(r"\?\s*([\w'.\[\]:]+)\s*:\s*([\w'.\[\]:]+)\s*;", line)
    if found and found.group(1) != found.group(2):
        return (line[:found.start(1)] + found.group(2) + " : " + found.group(1) +
                line[found.end(2):])
    found = re.search(r"=\s*([\w.\[\]]+)\s*-\s*([\w.\[\]]+)\s*;", line)
    if (found and found.group(1) != found.group(2) and
            all(g.count("[") == g.count("]") for g in found.groups())):
        return (line[:found.start(1)] + found.group(2) + " - " + found.group(1) +
                line[found.end(2):])
    return None


def op_drop(line):
    found = re.search(r"\s*(&&|\|\|)\s*[^&|();]+(?=\)|;)", line)
    if found:
        return line[:found.start()] + line[found.end():]
    found = re.search(r"\s*\+\s*[\w.\[\]']+(?=\s*;)", line)
    if found:
        return line[:found.start()] + line[found.end():]
    return None


OPERATORS = (
    ("invert condition", op_invert),
    ("== to !=", op_eq),
    ("< to <=", op_lt),
    ("+ to -", op_plus),
    ("constant off by one", op_constant),
    ("stuck enable", op_stuck),
    ("swapped operands", op_swap),
    ("dropped term", op_drop),
)


def mutate(line, key):
    """First applicable operator from an offset fixed by the line's text."""
    start = int(hashlib.sha256(key.encode()).hexdigest(), 16) % len(OPERATORS)
    for step in range(len(OPERATORS)):
        name, operator = OPERATORS[(start + step) % len(OPERATORS)]
        new = operator(line)
        if new is not None and new != line:
            return name, new
    return None, None


# -----------------------------------------------------------------------------
# Candidate lines
# -----------------------------------------------------------------------------
def unit_files(root, unit):
    flist = os.path.join(root, "rtl", unit, f"{unit}.f")
    files = []
    if not os.path.exists(flist):
        return files
    with open(flist, encoding="utf-8") as handle:
        for raw in handle:
            entry = raw.split("//")[0].strip()
            # Packages hold types and constant tables, not logic
            if (entry.endswith(".sv") and entry.startswith(f"rtl/{unit}/") and
                    not entry.endswith("_pkg.sv")):
                files.append(entry)
    return files


def candidates(root, units, taken):
    control, datapath = [], []
    for unit in units:
        for path in unit_files(root, unit):
            with open(os.path.join(root, path), encoding="utf-8") as handle:
                lines = handle.read().split("\n")
            in_checks = False
            for number, text in enumerate(lines, 1):
                if re.match(r"^`ifndef SYNTHESIS", text):
                    in_checks = True
                if in_checks:
                    if text.startswith("`endif"):
                        in_checks = False
                    continue
                if ((path, number) in taken or SKIP_RE.match(text) or not text.strip() or
                        RESET_RE.search(text) or TABLE_RE.match(text)):
                    continue
                name, new = mutate(text, f"{path}:{number}:{text}")
                if name is None:
                    continue
                row = (unit, path, number, text, new)
                (control if CONTROL_RE.search(text) else datapath).append(row)
    return control, datapath


def shuf_pick(rows, count, seed, build):
    """Pick rows with shuf, from a random source fixed by the seed."""
    os.makedirs(build, exist_ok=True)
    source = os.path.join(build, f"random_source_{seed}")
    with open(source, "wb") as handle:
        block = seed.encode()
        for _ in range(4096):
            block = hashlib.sha256(block).digest()
            handle.write(block)
    listing = "\n".join(str(n) for n in range(len(rows))) + "\n"
    picked = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input=listing, capture_output=True, text=True, check=True)
    return [rows[int(n)] for n in picked.stdout.split()]


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def read_table(path):
    rows = []
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for raw in handle:
                if raw.startswith("#") or not raw.strip():
                    continue
                fields = raw.rstrip("\n").split("\t")
                if fields[0] == "id":
                    continue
                rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(path, rows):
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


def test_targets(root):
    result = subprocess.run(["make", "-s", "--no-print-directory", "print-TESTS"], cwd=root,
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


# The controller's unit benches each compile a few of its files. A row on one
# of those files runs that bench first and then the top-level scenarios. Lint
# targets are left out, because a stop in lint reads as a build error, and so
# are the model, reference and header checks, which read no RTL.
FPC_NO_RTL = ("test-fpc-model", "test-fpc-ref", "test-fpc-regs-header")
FPC_BENCH = {
    "cent": "cent", "law": "law", "drive": "law", "mac": "law", "mode": "mode",
    "spiral": "mode", "out": "mode", "tlm_fifo": "mode", "regs": "regs",
    "counters": "regs", "stats": "regs",
}


def known_failures(root):
    """Tests expected to fail, which can kill no mutant."""
    path = os.path.join(root, "dv", "known_failures.txt")
    if not os.path.exists(path):
        return set()
    with open(path, encoding="utf-8") as handle:
        return {raw.split()[0] for raw in handle if raw.strip() and not raw.startswith("#")}


def unit_test(unit, targets, path):
    own = [t for t in targets if t == f"test-{unit}" or t.startswith(f"test-{unit}-")]
    if unit != "fpc":
        return " ".join(own)
    benches = {f"test-fpc-{bench}" for bench in FPC_BENCH.values()}
    stem = os.path.basename(path)[len("cpd_fpc_"):-len(".sv")]
    first = [f"test-fpc-{FPC_BENCH[stem]}"] if stem in FPC_BENCH else []
    scenarios = [t for t in own
                 if t not in benches and t not in FPC_NO_RTL and not t.endswith("-lint")]
    return " ".join([t for t in first if t in own] + scenarios)


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines.")
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/infra/mutants")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="cpd-mutants-1")
    parser.add_argument("--unit", action="append", help="units to draw from (default all)")
    args = parser.parse_args()

    table_path = os.path.join(args.root, args.table)
    rows = read_table(table_path)
    taken = {(r["file"], int(r["line"])) for r in rows}
    units = args.unit or UNITS
    failing = known_failures(args.root)
    targets = [t for t in test_targets(args.root) if t not in failing]

    control, datapath = candidates(args.root, units, taken)
    half = args.count // 2
    if len(control) < half or len(datapath) < args.count - half:
        sys.exit(f"draw: {len(control)} control and {len(datapath)} datapath lines, "
                 f"too few for {args.count}")
    picked = (shuf_pick(control, half, args.seed + "-control", args.build) +
              shuf_pick(datapath, args.count - half, args.seed + "-datapath", args.build))

    next_id = max((int(r["id"]) for r in rows), default=0) + 1
    missing = set()
    for unit, path, number, old, new in picked:
        test = unit_test(unit, targets, path)
        if not test:
            missing.add(unit)
        rows.append({"id": next_id, "unit": unit, "file": path, "line": number,
                     "old": old, "new": new, "test": test or f"test-{unit}"})
        next_id += 1
    write_table(table_path, rows)
    print(f"draw: {len(picked)} rows added, {len(rows)} in the table")
    if missing:
        print(f"draw: no test target yet for {' '.join(sorted(missing))}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
