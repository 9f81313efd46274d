#!/usr/bin/env python3
# =============================================================================
# check_regs.py : compares a register header with its Interface chapter
# =============================================================================

import argparse
import os
import re
import subprocess
import sys
import tempfile

# Field tables by section title, with the register they describe
FIELD_SECTIONS = {
    "Identification": "VERSION",
    "Control": "CTRL",
    "Error flags": "ERROR",
    "Forced mode": "FM_MODE",
    "Status": "STATUS",
}


def read_tables(text):
    """Yield (section title, rows) for every simple table in the document."""
    lines = text.splitlines()
    title = ""
    i = 0
    while i < len(lines):
        line = lines[i]
        if i + 1 < len(lines) and re.fullmatch(r"[-^=]{3,}", lines[i + 1]) and line.strip() \
                and not line.startswith("="):
            title = line.strip()
        if re.fullmatch(r"=+( +=+)+ *", line):
            spans = [m.span() for m in re.finditer(r"=+", line)]
            rows = []
            i += 1
            rules = 1
            while i < len(lines) and rules < 3:
                if re.fullmatch(r"=+( +=+)+ *", lines[i]):
                    rules += 1
                elif lines[i].strip():
                    cells = []
                    for n, (start, end) in enumerate(spans):
                        stop = spans[n + 1][0] if n + 1 < len(spans) else len(lines[i])
                        cells.append(lines[i][start:stop].strip())
                    # continuation lines have an empty first cell
                    if cells[0] == "" and rows:
                        continue_row = rows[-1]
                        for n, cell in enumerate(cells):
                            if cell:
                                continue_row[n] = (continue_row[n] + " " + cell).strip()
                    else:
                        rows.append(cells)
                i += 1
            yield title, rows
            continue
        i += 1


def read_header(path):
    macros = {}
    for line in open(path, encoding="utf-8"):
        m = re.match(r"#define\s+(CPD_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\b", line)
        if m:
            macros[m.group(1)] = int(m.group(2), 0)
    return macros


def bit_range(text):
    m = re.fullmatch(r"(\d+)(?::(\d+))?", text)
    if not m:
        return None
    high = int(m.group(1))
    low = int(m.group(2)) if m.group(2) else high
    return high, low


def field_reset(text):
    """Reset column value as an integer, None where the text gives no number."""
    text = text.strip()
    if re.fullmatch(r"0x[0-9A-Fa-f]+", text):
        return int(text, 16)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


# Field cells of the fine-pointing controller: "[hi:lo] NAME, ..." for named
# fields and "[hi:lo] description" for the others
FPC_RANGE = re.compile(r"\[(\d+)(?::(\d+))?\]\s*([^\[]*)")
FPC_NAME = re.compile(r"([A-Z][A-Z0-9_]*)(?:$|[,.]|\s*\()")


def number(text):
    return int(text, 0)


def fpc_fields(register, cell, expect):
    """Check the field macros of one register from its table cell."""
    named = []
    unnamed = []
    for m in FPC_RANGE.finditer(cell):
        high = int(m.group(1))
        low = int(m.group(2)) if m.group(2) else high
        description = m.group(3).strip()
        name = FPC_NAME.match(description)
        if name:
            named.append((name.group(1), high, low))
        else:
            word = re.match(r"\w*", description).group(0)
            unnamed.append((word.upper(), high, low))
    fields = named
    if len(unnamed) == 1:
        _, high, low = unnamed[0]
        expect(f"CPD_FPC_{register}_MASK", ((1 << (high - low + 1)) - 1) << low)
    else:
        fields = named + unnamed
    for field, high, low in fields:
        expect(f"CPD_FPC_{register}_{field}_SHIFT", low)
        expect(f"CPD_FPC_{register}_{field}_MASK", ((1 << (high - low + 1)) - 1) << low)
    stride = re.search(r"\[(\d+)s\+\d+:(\d+)s\]", cell)
    if stride:
        expect(f"CPD_FPC_{register}_STRIDE", int(stride.group(1)))
    reset = re.search(r"reset (0x[0-9A-Fa-f]+|\d+)", cell)
    if reset:
        expect(f"CPD_FPC_{register}_RESET", number(reset.group(1)))
    if re.fullmatch(r"0x[0-9A-Fa-f]+", cell):
        expect(f"CPD_FPC_{register}_VALUE", number(cell))


def check_coef_macro(header, base, last, formula, count, errors):
    """Compile the coefficient address macro and compare every address."""
    step_a, step_s, step_c = formula
    program = [f'#include "{os.path.abspath(header)}"', "#include <stdio.h>", "int main(void) {"]
    expected = []
    for a in range((last - base) // step_a + 1):
        for s in range(step_a // step_s):
            for c in range(count):
                program.append(f'  printf("%u\\n", (unsigned)CPD_FPC_COEF_ADDR({a}, {s}, {c}));')
                expected.append(base + step_a * a + step_s * s + step_c * c)
    program.append("  return 0;\n}")
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "coef.c")
        binary = os.path.join(folder, "coef")
        with open(source, "w", encoding="utf-8") as handle:
            handle.write("\n".join(program) + "\n")
        result = subprocess.run(["gcc", "-std=c99", "-Wall", "-Werror", "-o", binary, source],
                                capture_output=True, text=True)
        if result.returncode != 0:
            errors.append("coefficient address macro does not build: " + result.stderr.strip())
            return 0
        got = [int(v) for v in subprocess.run([binary], capture_output=True, text=True,
                                              check=True).stdout.split()]
    if got != expected:
        errors.append("CPD_FPC_COEF_ADDR differs from the address rule of the datasheet")
    return len(expected)


def check_fpc(text, expect, errors, header):
    """Checks against the Fine-Pointing Controller Interface chapter."""
    coef = None
    for _title, rows in read_tables(text):
        head = rows[0] if rows else []
        if head[:2] != ["Address", "Name"]:
            continue
        column = head.index("Content") if "Content" in head else head.index("Fields")
        for row in rows[1:]:
            address, name, cell = row[0], row[1].split()[0], row[column]
            expect(f"CPD_FPC_REG_{name}", number(address))
            fpc_fields(name, cell, expect)
            if "Reset" in head:
                expect(f"CPD_FPC_{name}_RESET", number(row[head.index("Reset")]))
            span = re.search(r"to (0x[0-9A-Fa-f]+)", row[1])
            if span:
                coef = (name, number(address), number(span.group(1)), cell)

    # Coefficient block
    if coef is None:
        errors.append("coefficient block not found in the loop set table")
    else:
        name, base, last, cell = coef
        rule = re.search(r"(0x[0-9A-Fa-f]+) \+ (0x[0-9A-Fa-f]+) a \+ (0x[0-9A-Fa-f]+) s "
                         r"\+ (\d+) c, c = 0 to (\d+) for ([\w, ]+?),\s*\[", cell)
        if rule is None or number(rule.group(1)) != base:
            errors.append("coefficient address rule not found")
        else:
            formula = tuple(number(rule.group(k)) for k in (2, 3, 4))
            count = int(rule.group(5)) + 1
            for index, coefficient in enumerate(rule.group(6).split(", ")):
                expect(f"CPD_FPC_{name}_{coefficient.upper()}", index)
            if check_coef_macro(header, base, last, formula, count, errors) == 0:
                errors.append("coefficient addresses not checked")

    # Codes and bits given in the text, which wraps anywhere
    text = " ".join(text.split())
    codes = re.search(r"mode codes are ([^.]+)\.", text)
    if codes is None:
        errors.append("mode codes not found")
    else:
        for mode, value in re.findall(r"([A-Z]+) (\d+)", codes.group(1)):
            expect(f"CPD_FPC_MODE_{mode}", int(value))
    bits = re.search(r"status bits \[7:0\] are, from bit 0: ([A-Z_, ]+ and [A-Z_]+)\.", text)
    if bits is None:
        errors.append("status bit order not found")
    else:
        for bit, field in enumerate(re.findall(r"[A-Z_]+", bits.group(1))):
            expect(f"CPD_FPC_STATUS_{field}_SHIFT", bit)
            expect(f"CPD_FPC_STATUS_{field}_MASK", 1 << bit)
    floors = re.findall(r"writes of (\w+) below (\d+) store \2", text, re.IGNORECASE)
    if len(floors) != 2:
        errors.append("register floors not found")
    for register, value in floors:
        expect(f"CPD_FPC_{register}_MIN", int(value))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--header", required=True)
    parser.add_argument("--datasheet", required=True)
    parser.add_argument("--kind", choices=["decoder", "fpc"], default="decoder",
                        help="register map layout of the datasheet")
    parser.add_argument("--min-values", type=int, default=80,
                        help="fewest values the datasheet must give")
    args = parser.parse_args()

    errors = []
    checked = 0
    macros = read_header(args.header)
    text = open(args.datasheet, encoding="utf-8").read()
    named = set()
    map_resets = {}
    field_resets = {}

    def add_field_reset(register, low, reset):
        value = field_reset(reset)
        if value is None or field_resets.get(register, 0) is None:
            field_resets[register] = None
        else:
            field_resets[register] = field_resets.get(register, 0) | (value << low)

    def expect(name, value):
        nonlocal checked
        checked += 1
        named.add(name)
        if name not in macros:
            errors.append(f"{name} missing from the header")
        elif macros[name] != value:
            errors.append(f"{name} is 0x{macros[name]:X}, the datasheet gives 0x{value:X}")

    if args.kind == "fpc":
        check_fpc(text, expect, errors, args.header)
    else:
        for title, rows in read_tables(text):
            header = rows[0] if rows else []
            body = rows[1:]
            if header[:4] == ["Offset", "Name", "Access", "Reset"]:
                for offset, name, _access, reset, *_ in body:
                    if name.startswith("CNT_*"):
                        continue
                    expect(f"CPD_REG_{name}", int(offset, 16))
                    if re.fullmatch(r"0x[0-9A-Fa-f]+", reset):
                        expect(f"CPD_{name}_RESET", int(reset, 16))
                        map_resets[name] = int(reset, 16)
            elif header[:2] == ["Offset", "Name"]:
                for offset, name, *_ in body:
                    expect(f"CPD_REG_{name}", int(offset, 16))
            elif header[:3] == ["Register", "Bits", "Field"]:
                for register, bits, field, *rest in body:
                    high, low = bit_range(bits)
                    expect(f"CPD_{register}_{field}_SHIFT", low)
                    expect(f"CPD_{register}_{field}_MASK", ((1 << (high - low + 1)) - 1) << low)
                    if header[3:4] == ["Reset"]:
                        add_field_reset(register, low, rest[0])
            elif header[:2] == ["Bits", "Field"] and title in FIELD_SECTIONS:
                register = FIELD_SECTIONS[title]
                for bits, field, *rest in body:
                    if field == "Reserved":
                        continue
                    high, low = bit_range(bits)
                    if "Reset" in header:
                        add_field_reset(register, low, rest[header.index("Reset") - 2])
                    expect(f"CPD_{register}_{field}_SHIFT", low)
                    expect(f"CPD_{register}_{field}_MASK", ((1 << (high - low + 1)) - 1) << low)
            elif header[:2] == ["Value", "State"]:
                for value, state, *_ in body:
                    expect(f"CPD_STATE_{state}", int(value))

        # Field resets must add up to the register reset of the map
        for register, value in field_resets.items():
            if value is None or register not in map_resets:
                continue
            checked += 1
            if value != map_resets[register]:
                errors.append(f"{register} fields reset to 0x{value:X}, the map gives "
                              f"0x{map_resets[register]:X}")

        # Action bits and half-buffer states given in the text
        for register, bit in re.findall(r"write of 1 to (\w+) bit (\d+)", text, re.IGNORECASE):
            field = register.split("_")[-1]
            expect(f"CPD_{register}_{field}_SHIFT", int(bit))
            expect(f"CPD_{register}_{field}_MASK", 1 << int(bit))
        states = re.search(r"half-buffer state is ((?:\d \w+(?:, | or )?)+)", text)
        if states is None:
            errors.append("half-buffer states not found in the datasheet")
        else:
            for value, state in re.findall(r"(\d) (\w+)", states.group(1)):
                expect(f"CPD_HB_{state.upper()}", int(value))

        # Counter block given as a range
        block = re.search(r"Counters, (0x[0-9A-Fa-f]+) to (0x[0-9A-Fa-f]+)", text)
        counters = sorted(v for k, v in macros.items() if k.startswith("CPD_REG_CNT_")
                          and k != "CPD_REG_CNT_CLEAR")
        checked += 1
        if block is None or not counters:
            errors.append("counter block not found")
        elif (counters[0], counters[-1]) != (int(block.group(1), 16), int(block.group(2), 16)) \
                or counters != list(range(counters[0], counters[-1] + 4, 4)):
            errors.append("counter offsets in the header do not fill the block of the map")

    # Every value in the header must come from the datasheet
    for name in sorted(set(macros) - named):
        errors.append(f"{name} is in the header but not in the datasheet")

    # The header must also stand alone as C
    result = subprocess.run(["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-fsyntax-only",
                             "-x", "c", args.header], capture_output=True, text=True)
    if result.returncode != 0:
        errors.append("header does not compile: " + result.stderr.strip())

    if checked < args.min_values:
        errors.append(f"only {checked} values found in the datasheet tables")
    for error in errors:
        print("ERROR:", error)
    print(f"{checked} values checked, {len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
