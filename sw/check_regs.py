#!/usr/bin/env python3
# =============================================================================
# check_regs.py : compares cpd_regs.h with the Interface chapter
# =============================================================================

import argparse
import re
import subprocess
import sys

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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--header", required=True)
    parser.add_argument("--datasheet", required=True)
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

    if checked < 80:
        errors.append(f"only {checked} values found in the datasheet tables")
    for error in errors:
        print("ERROR:", error)
    print(f"{checked} values checked, {len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
