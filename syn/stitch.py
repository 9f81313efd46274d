#!/usr/bin/env python3
# =============================================================================
# stitch.py : joins unit netlists into one top-level netlist
# =============================================================================

import argparse
import gzip
import re
import sys
from pathlib import Path

MODULE_RE = re.compile(r"^module (\\\S+|[A-Za-z_][\w$]*)\s*\(")
INSTANCE_RE = re.compile(r"^  (\\\S+|[A-Za-z_][\w$]*) +(#\(|\\\S+ +\(|[A-Za-z_][\w$\[\].]* +\()$")
PARAMS_END_RE = re.compile(r"^  \) (\\\S+ +|[A-Za-z_][\w$\[\].]* +)\($")
PARAM_RE = re.compile(r"^    \.(\w+)\((.*)\),?$")
LIB_CELL_RE = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)")
PORT_RE = re.compile(r"^  (input|output|inout)\b")
MAX_PROBLEMS = 20
KEYWORDS = {"input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1",
            "parameter", "localparam", "specify", "endspecify", "always", "initial"}


class StitchError(Exception):
    pass


def name_key(name):
    return name[1:] if name.startswith("\\") else name


def renamed(name, suffix):
    return f"{name}{suffix}" if suffix else name


# Sized binary, decimal or plain integer literals of the netlist writer
def literal(text):
    match = re.fullmatch(r"(?:\d+)?'s?([bdh])([0-9a-fA-F_]+)", text.strip())
    if match:
        base = {"b": 2, "d": 10, "h": 16}[match.group(1)]
        return int(match.group(2).replace("_", ""), base)
    if re.fullmatch(r"-?\d+", text.strip()):
        return int(text)
    raise StitchError(f"parameter value {text} is not an integer")


def liberty_cells(paths):
    cells = set()
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as handle:
            for line in handle:
                match = LIB_CELL_RE.match(line)
                if match:
                    cells.add(match.group(1))
    if not cells:
        raise StitchError("no cells in the liberty files")
    return cells


# -----------------------------------------------------------------------------
# Netlist pass
# -----------------------------------------------------------------------------
class Stitcher:
    def __init__(self, args):
        self.variant_module = args.variant_module
        self.variant_param = args.variant_param
        self.variant_of = dict(pair.split("=") for pair in args.variant_of)
        self.expect = {key: int(value) for key, value in
                       (pair.split("=") for pair in args.expect)}
        self.liberty = liberty_cells(args.liberty)
        self.defined = {}
        self.instances = []
        self.foreign = set()

    def variant_name(self, value):
        return f"{self.variant_module}_e{value}"

    # Each stored module keeps its source, for the error messages
    def define(self, name, source):
        key = name_key(name)
        if key in self.defined:
            raise StitchError(f"module {key} defined in {self.defined[key]} and {source}")
        self.defined[key] = source

    def instance_type(self, cell, params, instance, module, source):
        key = name_key(cell)
        if key == self.variant_module:
            if self.variant_param not in params:
                raise StitchError(f"{module}.{instance} has no {self.variant_param} in {source}")
            value = str(literal(params[self.variant_param]))
            if value not in self.variant_of:
                raise StitchError(f"no variant of {key} for {self.variant_param}={value}")
            key = self.variant_name(self.variant_of[value])
            cell = key
        for name, value in self.expect.items():
            if name in params and literal(params[name]) != value:
                raise StitchError(f"{module}.{instance} has {name}={literal(params[name])}, "
                                  f"its netlist was built with {value}")
        if key not in self.liberty:
            self.instances.append((key, module, instance, source))
        return cell

    def read(self, path, output, suffix, local):
        source = str(path)
        lines = iter(open(path))
        module = None
        for line in lines:
            match = MODULE_RE.match(line)
            if match:
                name = renamed(match.group(1), suffix)
                line = line.replace(match.group(1), name, 1)
                module = name_key(name)
                self.define(name, source)
            elif line.startswith("endmodule"):
                module = None
            elif module is not None:
                line = self.instance_line(line, lines, module, source, suffix, local)
            output.write(line)
        if module is not None:
            raise StitchError(f"module {module} not closed in {source}")

    # Parameter lists are dropped, and variant instances renamed
    def instance_line(self, line, lines, module, source, suffix, local):
        match = INSTANCE_RE.match(line)
        if not match or match.group(1) in KEYWORDS:
            return line
        cell = match.group(1)
        params = {}
        if match.group(2) == "#(":
            for param_line in lines:
                end = PARAMS_END_RE.match(param_line)
                if end:
                    instance = end.group(1).strip()
                    break
                param = PARAM_RE.match(param_line.rstrip())
                if not param:
                    raise StitchError(f"unparsed parameter line in {source}: {param_line.strip()}")
                params[param.group(1)] = param.group(2)
            else:
                raise StitchError(f"parameter list of {cell} not closed in {source}")
        else:
            instance = match.group(2)[:-1].strip()
        if name_key(cell) in local:
            cell = renamed(cell, suffix)
        cell = self.instance_type(cell, params, instance, module, source)
        if name_key(cell) not in local and name_key(cell) not in self.liberty:
            self.foreign.add(module)
        return f"  {cell} {instance} (\n"

    # Modules that instantiate another netlist's modules are kept whole, the
    # rest as ports only, for a check of the connections between netlists
    def write_interfaces(self, stitched, path):
        with open(stitched) as source, open(path, "w") as output:
            keep = False
            header = False
            for line in source:
                match = MODULE_RE.match(line)
                if match:
                    keep = name_key(match.group(1)) in self.foreign
                    header = True
                if header or keep or PORT_RE.match(line) or line.startswith("endmodule"):
                    output.write(line)
                if header and line.rstrip().endswith(");"):
                    header = False


def module_names(path, suffix=""):
    names = set()
    with open(path) as handle:
        for line in handle:
            match = MODULE_RE.match(line)
            if match:
                names.add(name_key(renamed(match.group(1), suffix)))
    if not names:
        raise StitchError(f"no module in {path}")
    return names


# -----------------------------------------------------------------------------
# Checks and output
# -----------------------------------------------------------------------------
def stitch(args):
    stitcher = Stitcher(args)
    inputs = [(args.glue, "")] + [(path, "") for path in args.units]
    for pair in args.variant:
        value, path = pair.split("=", 1)
        inputs.append((path, f"_e{value}"))
    for path, _ in inputs:
        if not Path(path).is_file():
            raise StitchError(f"no netlist {path}")

    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    with open(out, "w") as output:
        for path, suffix in inputs:
            local = module_names(path, suffix)
            if suffix:
                local |= module_names(path)
            stitcher.read(path, output, suffix, local)

    # Every instance resolves and every module is used
    missing = sorted({f"{key} (in {module}, {source})" for key, module, _, source
                      in stitcher.instances if key not in stitcher.defined})
    used = {key for key, _, _, _ in stitcher.instances}
    unused = sorted(key for key in stitcher.defined if key not in used and key != args.top)
    if args.top not in stitcher.defined:
        missing.insert(0, f"{args.top} (the top)")
    if missing or unused:
        out.unlink()
        problems = [f"module {key} is not defined" for key in missing]
        problems += [f"module {key} ({stitcher.defined[key]}) is never instantiated"
                     for key in unused]
        for problem in problems[:MAX_PROBLEMS]:
            print(f"stitch: {problem}", file=sys.stderr)
        if len(problems) > MAX_PROBLEMS:
            print(f"stitch: and {len(problems) - MAX_PROBLEMS} more", file=sys.stderr)
        return 1

    if args.interfaces:
        stitcher.write_interfaces(out, args.interfaces)
    print(f"stitch: {len(stitcher.defined)} modules, {len(stitcher.instances)} module instances")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--glue", required=True, help="netlist of the top with units as black boxes")
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--variant-module", default="")
    parser.add_argument("--variant-param", default="")
    parser.add_argument("--variant", nargs="*", default=[], help="VALUE=NETLIST")
    parser.add_argument("--variant-of", nargs="*", default=[], help="VALUE=VARIANT")
    parser.add_argument("--expect", nargs="*", default=[], help="PARAM=VALUE of every unit")
    parser.add_argument("--liberty", nargs="+", required=True)
    parser.add_argument("--interfaces", help="modules that cross netlists, others as ports only")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    try:
        return stitch(args)
    except (OSError, StitchError) as error:
        print(f"stitch: {error}", file=sys.stderr)
        Path(args.out).unlink(missing_ok=True)
        return 1


if __name__ == "__main__":
    sys.exit(main())
