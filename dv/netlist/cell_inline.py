#!/usr/bin/env python3
# =============================================================================
# cell_inline.py : netlist cells rewritten as primitives for Icarus
# =============================================================================

import argparse
import itertools
import re
import sys
from pathlib import Path

PRIMITIVES = {"and", "nand", "or", "nor", "xor", "xnor", "buf", "not"}

MODULE_RE = re.compile(r"\bmodule\s+(\w+)\s*\((.*?)\)\s*;(.*?)\bendmodule", re.S)
UDP_RE = re.compile(r"\bprimitive\s+(\w+)\s*\(")
INSTANCE_RE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\(")

# Icarus keeps every attribute, and the netlist has one on almost every net
ATTRIBUTE_RE = re.compile(r"^\s*\(\*.*\*\)\s*$")


class InlineError(Exception):
    pass


# -----------------------------------------------------------------------------
# Cell library
# -----------------------------------------------------------------------------
def strip_library(text):
    text = re.sub(r"//[^\n]*", "", text)
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    text = re.sub(r"\bspecify\b.*?\bendspecify\b", "", text, flags=re.S)
    return re.sub(r"\bprimitive\b.*?\bendprimitive\b", "", text, flags=re.S)


def names(declaration):
    return [name.strip() for name in declaration.split(",") if name.strip()]


# A cell is rewritten only when its function is made of gate and table
# primitives, and any other cell stays a module instance. The delayed_ nets
# are driven by the timing checks, which Icarus ties to their reference pins
# when specify blocks are ignored, so they are tied here too.
def read_cell(name, body, udps):
    inputs, outputs, wires, regs, gates = [], [], [], [], []
    for statement in body.split(";"):
        statement = " ".join(statement.split())
        if not statement:
            continue
        keyword = statement.split()[0]
        rest = statement[len(keyword):]
        if keyword == "input":
            inputs += names(rest)
        elif keyword == "output":
            outputs += names(rest)
        elif keyword == "wire":
            wires += names(rest)
        elif keyword == "reg":
            regs += names(rest)
        elif keyword in PRIMITIVES or keyword in udps:
            match = re.fullmatch(r"(\w+)\s*(?:\w+\s*)?\((.*)\)", statement)
            if not match:
                return None
            gates.append((keyword, [term.strip() for term in match.group(2).split(",")]))
        elif keyword.startswith("`"):
            continue
        else:
            return None
    # Gates that feed only the timing check conditions are dropped
    drivers = {terms[0]: terms[1:] for _, terms in gates}
    needed, stack = set(), list(outputs)
    while stack:
        term = stack.pop()
        if term in needed:
            continue
        needed.add(term)
        stack += drivers.get(term, [])
    gates = [(gate, terms) for gate, terms in gates if terms[0] in needed]
    wires = [wire for wire in wires if wire in needed]
    driven = {terms[0] for _, terms in gates}
    ports = set(inputs) | set(outputs)
    ties = {}
    for wire in wires:
        if wire in driven:
            continue
        reference = wire[len("delayed_"):] if wire.startswith("delayed_") else None
        if reference not in inputs:
            return None
        ties[wire] = reference
    for _, terms in gates:
        for term in terms:
            if term not in ports and term not in wires and term not in regs:
                return None
    return {"inputs": inputs, "outputs": outputs, "regs": regs, "gates": gates,
            "wires": [wire for wire in wires if wire not in ties], "ties": ties}


def read_library(paths):
    texts = [Path(path).read_text() for path in paths]
    udps = {name for text in texts for name in UDP_RE.findall(text)}
    cells, skipped = {}, []
    for text in texts:
        for match in MODULE_RE.finditer(strip_library(text)):
            cell = read_cell(match.group(1), match.group(3), udps)
            if cell is None:
                skipped.append(match.group(1))
            else:
                cells[match.group(1)] = cell
    return cells, skipped


# -----------------------------------------------------------------------------
# Combinational cells as table primitives
# -----------------------------------------------------------------------------
# A gate primitive reads Z as X, and so does a table primitive, so a table
# listing the gate network's output for every 0, 1 and X input gives the
# same values as the network. Rows with an X output are left out, because a
# table primitive gives X for any input it does not list.
def gate_value(gate, values):
    if gate in ("buf", "not"):
        value = values[0]
    elif gate in ("and", "nand"):
        value = "0" if "0" in values else "x" if "x" in values else "1"
    elif gate in ("or", "nor"):
        value = "1" if "1" in values else "x" if "x" in values else "0"
    else:
        value = "x" if "x" in values else str(values.count("1") % 2)
    if gate in ("not", "nand", "nor", "xnor") and value != "x":
        value = "1" if value == "0" else "0"
    return value


def is_combinational(cell):
    return not cell["regs"] and all(gate in PRIMITIVES for gate, _ in cell["gates"])


def table_primitive(name, cell, output):
    drivers = {terms[0]: (gate, terms[1:]) for gate, terms in cell["gates"]}
    inputs = cell["inputs"]

    def value(term, row):
        if term in row:
            return row[term]
        gate, operands = drivers[term]
        return gate_value(gate, [value(operand, row) for operand in operands])

    lines = [f"primitive {name} ({output}, {', '.join(inputs)});",
             f"  output {output};", f"  input {', '.join(inputs)};", "  table"]
    for levels in itertools.product("01x", repeat=len(inputs)):
        result = value(output, dict(zip(inputs, levels)))
        if result != "x":
            lines.append(f"    {' '.join(levels)} : {result};")
    return lines + ["  endtable", "endprimitive", ""]


# -----------------------------------------------------------------------------
# Netlist rewrite
# -----------------------------------------------------------------------------
# Pin list of one instance. Escaped names end at white space and may hold
# brackets, so they are skipped whole.
def read_pins(text):
    pins = {}
    position = 0
    while True:
        start = text.find(".", position)
        if start < 0:
            return pins
        match = re.match(r"\.(\w+)\s*\(", text[start:])
        if not match:
            raise InlineError(f"unparsed pin list: {text.strip()[:200]}")
        index = start + match.end()
        depth = 1
        expression = []
        while depth:
            if index >= len(text):
                raise InlineError(f"unterminated pin list: {text.strip()[:200]}")
            char = text[index]
            if char == "\\":
                end = index
                while end < len(text) and not text[end].isspace():
                    end += 1
                expression.append(text[index:end] + " ")
                index = end
                continue
            if char == "(":
                depth += 1
            elif char == ")":
                depth -= 1
                if depth == 0:
                    break
            expression.append(char)
            index += 1
        value = "".join(expression).strip()
        pins[match.group(1)] = value + " " if "\\" in value else value
        position = index + 1


class Rewriter:
    def __init__(self, cells):
        self.cells = cells
        self.count = 0
        self.expanded = 0
        self.notifier = False
        self.tables = {}

    def fresh(self):
        self.count += 1
        return f"_cpd_cell_{self.count}_"

    def expand(self, kind, text):
        cell = self.cells[kind]
        pins = read_pins(text)
        unknown = set(pins) - set(cell["inputs"]) - set(cell["outputs"])
        if unknown:
            raise InlineError(f"{kind} has no pin {sorted(unknown)[0]}")
        local = {}
        lines = []

        # One table primitive per driven output of a combinational cell
        if is_combinational(cell):
            terms = ", ".join(pins.get(port) or "1'bz" for port in cell["inputs"])
            for port in cell["outputs"]:
                if pins.get(port):
                    name = f"cpd_table_{kind}_{port}"
                    self.tables[name] = (cell, port)
                    lines.append(f"  {name} ({pins[port]}, {terms});")
            self.expanded += 1
            return lines

        # Ports, internal nets and the timing check notifier
        for port in cell["inputs"]:
            local[port] = pins.get(port) or "1'bz"
        for port in cell["outputs"]:
            if pins.get(port):
                local[port] = pins[port]
            else:
                local[port] = self.fresh()
                lines.append(f"  wire {local[port]};")
        for wire in cell["wires"]:
            local[wire] = self.fresh()
            lines.append(f"  wire {local[wire]};")
        for wire, reference in cell["ties"].items():
            local[wire] = local[reference]
        if cell["regs"]:
            if not self.notifier:
                lines.append("  reg _cpd_cell_notifier_;")
                self.notifier = True
            for reg in cell["regs"]:
                local[reg] = "_cpd_cell_notifier_"

        for gate, terms in cell["gates"]:
            lines.append(f"  {gate} ({', '.join(local[term] for term in terms)});")
        self.expanded += 1
        return lines

    def run(self, source, target):
        statement = None
        kind = None
        with open(source) as netlist, open(target, "w") as out:
            for line in netlist:
                if statement is not None:
                    statement.append(line)
                    if line.rstrip().endswith(");"):
                        out.write("\n".join(self.expand(kind, "".join(statement))) + "\n")
                        statement = None
                    continue
                if line.startswith("module "):
                    self.notifier = False
                if ATTRIBUTE_RE.match(line):
                    continue
                match = INSTANCE_RE.match(line)
                if match and match.group(1) in self.cells:
                    kind = match.group(1)
                    statement = [line[match.end() - 1:]]
                    if line.rstrip().endswith(");"):
                        out.write("\n".join(self.expand(kind, statement[0])) + "\n")
                        statement = None
                    continue
                out.write(line)
            if statement is not None:
                raise InlineError("netlist ends inside an instance")
            for name, (cell, port) in sorted(self.tables.items()):
                out.write("\n" + "\n".join(table_primitive(name, cell, port)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--cells", nargs="+", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    cells, skipped = read_library(args.cells)
    rewriter = Rewriter(cells)
    try:
        rewriter.run(args.netlist, args.out)
    except (OSError, InlineError) as error:
        print(f"cell_inline: {error}", file=sys.stderr)
        return 1
    print(f"cell_inline: {rewriter.expanded} instances of {len(cells)} cells expanded, "
          f"{len(skipped)} library cells left as modules")
    return 0


if __name__ == "__main__":
    sys.exit(main())
