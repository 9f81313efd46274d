#!/usr/bin/env python3
# =============================================================================
# gen_stimulus.py : controller scenario, noise and disturbance files
# =============================================================================

import argparse
import hashlib
import json
import math
import os
import sys

import numpy as np

UPDATE_RATE = 40_000.0
UPDATE_CYCLES = 128
LSB_PER_SIGMA = 256

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
# name: (address, field mask, reset value)
CONTROL = {
    "ID": (0x000, 0xFFFFFFFF, 0x46504331),
    "VERSION": (0x004, 0xFFFFFFFF, 0x00010000),
    "CTRL": (0x008, 0x7, 0),
    "MODE": (0x00C, 0x7, 0),
    "STATUS": (0x010, 0xFF, 0),
    "IRQ_MASK": (0x014, 0xFF, 0),
    "OPEN_X": (0x018, 0xFFFF, 0),
    "OPEN_Y": (0x01C, 0xFFFF, 0),
    "LAST_ERR": (0x020, 0xFFFFFFFF, 0),
    "LAST_SIGMA": (0x024, 0x3FFFFFFF, 0),
    "LAST_DRIVE": (0x028, 0xFFFFFFFF, 0),
    "STAT_MSX": (0x070, 0xFFFFFFFF, 0),
    "STAT_MSY": (0x074, 0xFFFFFFFF, 0),
    "STAT_SEQ": (0x078, 0xFFFFFFFF, 0),
}
COUNTERS = ["CNT_TICK", "CNT_DARK", "CNT_TIMEOUT", "CNT_OVERRUN", "CNT_TLM_DROP",
            "CNT_LIMIT", "CNT_ACQ", "CNT_LOS", "CNT_SCAN_FAIL"]
for index, name in enumerate(COUNTERS):
    CONTROL[name] = (0x040 + 4 * index, 0xFFFFFFFF, 0)

LOOP = {
    "SPU": (0x100, 0x00000FFF, 0),
    "TICK_TO": (0x104, 0x00FFFFFF, 0x010000),
    "DARK_A": (0x108, 0x0FFFFFFF, 0),
    "DARK_B": (0x10C, 0x0FFFFFFF, 0),
    "DARK_C": (0x110, 0x0FFFFFFF, 0),
    "DARK_D": (0x114, 0x0FFFFFFF, 0),
    "SIG_MIN": (0x118, 0x3FFFFFFF, 16),
    "ACQ_THR": (0x11C, 0x3FFFFFFF, 256),
    "SETPOINT": (0x120, 0xFFFFFFFF, 0),
    "MAT00": (0x124, 0x00FFFFFF, 0),
    "MAT01": (0x128, 0x00FFFFFF, 0),
    "MAT10": (0x12C, 0x00FFFFFF, 0),
    "MAT11": (0x130, 0x00FFFFFF, 0),
    "INT_DB": (0x134, 0x0000FFFF, 0),
    "OUT_CFG": (0x138, 0x1F1FFF01, 0),
    "LIMIT_X": (0x13C, 0xFFFFFFFF, 0x7FFF8000),
    "LIMIT_Y": (0x140, 0xFFFFFFFF, 0x7FFF8000),
    "SLEW": (0x144, 0x0000FFFF, 0xFFFF),
    "PARK": (0x148, 0xFFFFFFFF, 0),
    "SCAN_CTR": (0x14C, 0xFFFFFFFF, 0),
    "SCAN_CFG": (0x150, 0x033FFFFF, 0),
    "DWELL_ACQ": (0x154, 0x00FFFFFF, 0x00010001),
    "LOS_HOLD": (0x158, 0xFFFFFFFF, 0x00000001),
    "SECT_X": (0x15C, 0x1F1F1F1F, 0x08080808),
    "SECT_Y": (0x160, 0x1F1F1F1F, 0x08080808),
}
COEF_NAMES = ["B0", "B1", "B2", "A1", "A2"]
for axis_index, axis in enumerate("XY"):
    for section in range(4):
        for coef_index, coef in enumerate(COEF_NAMES):
            LOOP[f"{coef}_{axis}{section}"] = (
                0x200 + 0x80 * axis_index + 0x20 * section + 4 * coef_index, 0x00FFFFFF, 0)

REGISTERS = dict(CONTROL)
REGISTERS.update(LOOP)
ADDRESS = {value[0]: name for name, value in REGISTERS.items()}

# field: (register, low bit, width, signed)
FIELDS = {
    "SP_X": ("SETPOINT", 0, 16, True), "SP_Y": ("SETPOINT", 16, 16, True),
    "DAC_OFFSET": ("OUT_CFG", 0, 1, False), "OFF_K": ("OUT_CFG", 8, 4, False),
    "OFF_DEC": ("OUT_CFG", 12, 4, False), "TLM_DEC": ("OUT_CFG", 16, 4, False),
    "TLM_EN": ("OUT_CFG", 20, 1, False), "STAT_W": ("OUT_CFG", 24, 5, False),
    "LO_X": ("LIMIT_X", 0, 16, True), "HI_X": ("LIMIT_X", 16, 16, True),
    "LO_Y": ("LIMIT_Y", 0, 16, True), "HI_Y": ("LIMIT_Y", 16, 16, True),
    "PARK_X": ("PARK", 0, 16, True), "PARK_Y": ("PARK", 16, 16, True),
    "SCAN_CX": ("SCAN_CTR", 0, 16, True), "SCAN_CY": ("SCAN_CTR", 16, 16, True),
    "SCAN_STEP": ("SCAN_CFG", 0, 16, False), "SCAN_RINGS": ("SCAN_CFG", 16, 6, False),
    "SCAN_RESTART": ("SCAN_CFG", 24, 1, False), "HOLD_TO_SCAN": ("SCAN_CFG", 25, 1, False),
    "SCAN_DWELL": ("DWELL_ACQ", 0, 16, False), "ACQ_N": ("DWELL_ACQ", 16, 8, False),
    "LOS_N": ("LOS_HOLD", 0, 16, False), "HOLD_MAX": ("LOS_HOLD", 16, 16, False),
}
for axis in "XY":
    for section in range(4):
        FIELDS[f"SHIFT_{axis}{section}"] = (f"SECT_{axis}", 8 * section, 3, False)
        FIELDS[f"BYPASS_{axis}{section}"] = (f"SECT_{axis}", 8 * section + 3, 1, False)
        FIELDS[f"INTEG_{axis}{section}"] = (f"SECT_{axis}", 8 * section + 4, 1, False)

MODES = {"IDLE": 0, "OPEN": 1, "SCAN": 2, "TRACK": 3, "HOLD": 4}


def seed_of(name):
    """Seed of a readable sequence name."""
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little")


def parse_int(text):
    return int(text, 0) if isinstance(text, str) else int(text)


# -----------------------------------------------------------------------------
# Reference controller and plant
# -----------------------------------------------------------------------------
def load_reference(path):
    """Loop set register values and mirror matrices of the reference file."""
    with open(path, encoding="utf-8") as handle:
        data = json.load(handle)
    registers = {}
    for entry in data["registers"]:
        name = ADDRESS.get(entry["address"])
        if name not in LOOP:
            sys.exit(f"{path}: {entry['name']} is not a loop set register")
        registers[name] = entry["value"] & 0xFFFFFFFF
    plant = data["plant_discrete"]
    if plant["update_rate_hz"] != UPDATE_RATE:
        sys.exit(f"{path}: update rate {plant['update_rate_hz']} Hz")
    matrices = {key: np.atleast_2d(np.array(plant[key], dtype=float)) for key in ("Ad", "Bd", "C")}
    return registers, matrices, data


def write_plant(matrices, path):
    ad = matrices["Ad"]
    bd = matrices["Bd"].reshape(-1)
    c_row = matrices["C"].reshape(-1)
    order = ad.shape[0]
    if ad.shape != (order, order) or bd.size != order or c_row.size != order:
        sys.exit("mirror matrices do not agree in size")
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(f"order {order}\n")
        handle.write("ad " + " ".join(f"{v:.17g}" for v in ad.reshape(-1)) + "\n")
        handle.write("bd " + " ".join(f"{v:.17g}" for v in bd) + "\n")
        handle.write("c " + " ".join(f"{v:.17g}" for v in c_row) + "\n")


# -----------------------------------------------------------------------------
# Noise and disturbance
# -----------------------------------------------------------------------------
def write_noise(name, samples, path):
    rng = np.random.default_rng(seed_of(name))
    normals = rng.standard_normal((samples, 4))
    np.savetxt(path, normals, fmt="%.9f")


def disturbance(spec, updates):
    """Spot disturbance in sigma per update, columns X and Y."""
    values = np.zeros((updates, 2))
    index = np.arange(updates)
    for tone in spec.get("tones", []):
        axis = "xy".index(tone["axis"])
        phase = tone.get("phase", 0.0)
        values[:, axis] += tone["sigma"] * np.sin(
            2 * np.pi * tone["hz"] * index / UPDATE_RATE + phase)
    walk = spec.get("walk")
    if walk:
        rng = np.random.default_rng(seed_of(walk["name"]))
        steps = rng.standard_normal((updates, 2)) * walk["sigma"]
        values += np.cumsum(steps, axis=0)
    for step in spec.get("steps", []):
        values[step["update"]:, 0] += step.get("x", 0.0)
        values[step["update"]:, 1] += step.get("y", 0.0)
    offset = spec.get("offset", [0.0, 0.0])
    values[:, 0] += offset[0]
    values[:, 1] += offset[1]
    return values


# -----------------------------------------------------------------------------
# Scenario expansion
# -----------------------------------------------------------------------------
class Scenario:
    def __init__(self, out_dir, reference):
        self.out_dir = out_dir
        self.reference = reference
        self.lines = []
        self.shadow = {name: value[2] for name, value in LOOP.items()}
        self.base = 0
        self.interval = UPDATE_CYCLES
        self.spu = 1

    def emit(self, line):
        self.lines.append(line)

    def write(self, name, value, resp=0, strobe=0xF, at_once=False):
        address = REGISTERS[name][0] if isinstance(name, str) else name
        self.emit(f"{'wr1' if at_once else 'wr'} {address:03x} {value & 0xFFFFFFFF:08x} "
                  f"{resp} {strobe:x}")
        loop_name = ADDRESS.get(address)
        if loop_name in LOOP and resp == 0:
            mask = 0
            for byte in range(4):
                if strobe >> byte & 1:
                    mask |= 0xFF << (8 * byte)
            mask &= LOOP[loop_name][1]
            self.shadow[loop_name] = (self.shadow[loop_name] & ~mask) | (value & mask)

    def assign(self, registers, setting):
        key, text = setting.split("=", 1)
        if text.startswith("ref."):
            # a named figure of the reference file, such as INT_DB_HALF_LSB
            if self.reference is None:
                sys.exit("the scenario needs the reference controller")
            value = int(self.reference[2]["fields"][text[4:]])
        else:
            value = parse_int(text)
        if key in FIELDS:
            register, low, width, _ = FIELDS[key]
            mask = ((1 << width) - 1) << low
            registers[register] = (registers[register] & ~mask) | ((value << low) & mask)
        elif key in LOOP:
            registers[key] = value & 0xFFFFFFFF
        else:
            sys.exit(f"unknown field {key}")

    def loop_set(self, start, settings):
        """Write a whole loop set: the reset set or the reference, changed."""
        registers = {name: value[2] for name, value in LOOP.items()}
        if start == "ref":
            if self.reference is None:
                sys.exit("the scenario needs the reference controller")
            registers.update(self.reference[0])
        for setting in settings:
            self.assign(registers, setting)
        for name in LOOP:
            self.write(name, registers[name])

    def change(self, settings):
        """Write only the registers whose shadow value changes."""
        registers = dict(self.shadow)
        for setting in settings:
            self.assign(registers, setting)
        for name in LOOP:
            if registers[name] != self.shadow[name]:
                self.write(name, registers[name])

    def update_cycle(self, update, offset=0):
        return self.base + ((update + 1) * self.spu - 1) * self.interval + offset

    def step(self, text):
        words = text.split()
        op = words[0]
        if op == "loop":
            self.loop_set(words[1], words[2:])
        elif op == "set":
            self.change(words[1:])
        elif op == "rst":
            self.shadow = {name: value[2] for name, value in LOOP.items()}
            self.emit(text)
        elif op == "commit":
            self.write("CTRL", 1, at_once=len(words) > 1 and words[1] == "now")
        elif op == "mode":
            code = MODES.get(words[1], None)
            value = parse_int(words[1]) if code is None else code
            resp = 2 if (value & 7) > 4 else 0
            self.write("MODE", value, resp, at_once=len(words) > 2 and words[2] == "now")
        elif op == "open":
            self.write("OPEN_X", parse_int(words[1]) & 0xFFFF)
            self.write("OPEN_Y", parse_int(words[2]) & 0xFFFF)
        elif op == "clear":
            self.write("STATUS", 0xFF)
        elif op == "irq":
            self.write("IRQ_MASK", parse_int(words[1]))
        elif op == "counters_clear":
            self.write("CTRL", 4)
        elif op == "start":
            self.base = parse_int(words[1])
            self.emit(f"qd_at {self.base}")
        elif op == "rebase":
            self.base = parse_int(words[1])
        elif op == "interval":
            self.interval = parse_int(words[1])
            self.emit(f"qd_interval {self.interval}")
        elif op == "spu":
            self.spu = parse_int(words[1])
            self.emit(f"qd_spu {self.spu}")
        elif op == "spot":
            values = spot_sample(float(words[1]), float(words[2]),
                                 float(words[4]) if len(words) > 4 else 100000.0)
            self.emit("qd_const " + " ".join(str(v) for v in values) + f" {words[3]}")
        elif op == "dark":
            self.emit(f"qd_const 200 200 200 200 {words[1]}")
        elif op == "read":
            # read NAME VALUE [MASK [RESP]], the value from the specification
            address = REGISTERS[words[1]][0] if words[1] in REGISTERS else parse_int(words[1])
            mask = parse_int(words[3]) if len(words) > 3 else 0xFFFFFFFF
            resp = parse_int(words[4]) if len(words) > 4 else 0
            self.emit(f"rd {address:03x} {parse_int(words[2]) & 0xFFFFFFFF:08x} {mask:08x} {resp}")
        elif op == "const":
            self.emit("qd_const " + " ".join(words[1:]))
        elif op == "plant":
            self.emit(f"qd_plant {words[1]}")
        elif op == "gap":
            self.emit(f"qd_gap {words[1]}")
        elif op.startswith("@"):
            # @K or @K+N or @K-N: the last cycle of update K, offset by N
            spec = op[1:]
            offset = 0
            for sign in "+-":
                if sign in spec:
                    spec, extra = spec.split(sign, 1)
                    offset = int(extra) * (1 if sign == "+" else -1)
            self.emit(f"at {self.update_cycle(int(spec), offset)}")
            if len(words) > 1:
                self.step(" ".join(words[1:]))
        else:
            self.emit(text)


# -----------------------------------------------------------------------------
# Samples of a still spot
# -----------------------------------------------------------------------------
def phi(value):
    return 0.5 * math.erfc(-value / math.sqrt(2.0))


def spot_sample(x, y, signal=100000.0, background=200.0):
    """Noise-free quadrant counts of a spot at (x, y) sigma."""
    right, up = phi(x), phi(y)
    shares = [right * up, (1 - right) * up, (1 - right) * (1 - up), right * (1 - up)]
    return [min(65535, int(math.floor(signal * share + background + 0.5))) for share in shares]


# -----------------------------------------------------------------------------
# Generated scenarios
# -----------------------------------------------------------------------------
def stored(name, value):
    """Read-back of a loop set or host register after a full write."""
    address, mask, _ = REGISTERS[name]
    value &= mask
    if name == "TICK_TO" and value < 128:
        value = 128
    if name == "SIG_MIN" and value < 16:
        value = 16
    return value


UNMAPPED = [0x02C, 0x030, 0x03C, 0x064, 0x06C, 0x07C, 0x080, 0x0FC, 0x164, 0x1FC, 0x214,
            0x218, 0x21C, 0x2F4, 0x2FC, 0x300, 0x7F0, 0xFFC]
READ_ONLY = ["ID", "VERSION", "LAST_ERR", "LAST_SIGMA", "LAST_DRIVE", "STAT_MSX", "STAT_MSY",
             "STAT_SEQ"] + COUNTERS


def regs_steps(case, scenario, rng):
    """Register map checks against the values of the interface chapter."""
    lines = []
    kind = case["generator"]
    if kind == "regs-map":
        for name, (address, mask, reset) in REGISTERS.items():
            if name in ("CTRL",):
                lines.append(f"read {name} 0")
            elif name == "MODE":
                lines.append(f"read {name} 0 0x37")
            else:
                lines.append(f"read {name} {reset}")
        for name in list(LOOP) + ["IRQ_MASK", "OPEN_X", "OPEN_Y"]:
            for value in (0xFFFFFFFF, 0, int(rng.integers(0, 1 << 32)),
                          int(rng.integers(0, 1 << 32))):
                lines.append(f"wr {REGISTERS[name][0]:03x} {value:08x} 0 f")
                lines.append(f"read {name} {stored(name, value)}")
        for value in (0, 1, 127, 128, 129, 0xFFFFFF):
            lines.append(f"wr {REGISTERS['TICK_TO'][0]:03x} {value:08x} 0 f")
            lines.append(f"read TICK_TO {stored('TICK_TO', value)}")
        for value in (0, 15, 16, 17, 0x3FFFFFFF, 0xC0000005):
            lines.append(f"wr {REGISTERS['SIG_MIN'][0]:03x} {value:08x} 0 f")
            lines.append(f"read SIG_MIN {stored('SIG_MIN', value)}")
        # leave a random shadow set for the final read-back
        for name in LOOP:
            lines.append(f"wr {REGISTERS[name][0]:03x} {int(rng.integers(0, 1 << 32)):08x} 0 f")
    elif kind == "regs-strobes":
        for name in list(LOOP) + ["IRQ_MASK", "OPEN_X", "OPEN_Y"]:
            address, mask, _ = REGISTERS[name]
            old = int(rng.integers(0, 1 << 32))
            lines.append(f"wr {address:03x} {old:08x} 0 f")
            expected = stored(name, old)
            for strobe in case.get("strobes", (0x0, 0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0x3, 0xC)):
                new = int(rng.integers(0, 1 << 32))
                lines.append(f"wr {address:03x} {new:08x} 0 {strobe:x}")
                bytes_mask = 0
                for byte in range(4):
                    if strobe >> byte & 1:
                        bytes_mask |= 0xFF << (8 * byte)
                merged = (expected & ~bytes_mask) | (new & bytes_mask)
                if name == "TICK_TO" and (merged & mask) < 128:
                    merged = 128
                if name == "SIG_MIN" and (merged & mask) < 16:
                    merged = 16
                expected = merged & mask
                lines.append(f"read {name} {expected}")
        # action bits act only when their byte is strobed
        lines.append("wr 008 00000001 0 e")
        lines.append("read STATUS 0 0x000100FF")
        lines.append("wr 008 00000004 0 e")
        lines.append("wr 00c 00000001 0 e")
        lines.append("read MODE 0 0x17")
    elif kind == "regs-responses":
        for address in UNMAPPED:
            lines.append(f"read {address} 0 0xFFFFFFFF 2")
            lines.append(f"wr {address:03x} {int(rng.integers(0, 1 << 32)):08x} 2 f")
        for name in READ_ONLY:
            lines.append(f"wr {REGISTERS[name][0]:03x} ffffffff 0 f")
            lines.append(f"read {name} {REGISTERS[name][2]}")
        for code in (5, 6, 7, 0xFFFFFFFD):
            lines.append(f"wr 00c {code:08x} {2 if (code & 7) > 4 else 0} f")
            lines.append("read MODE 0 0x17")
        lines.append("read CTRL 0")
    return lines



def ratio_steps(case, scenario, rng):
    """Sums at every leading-one position of sigma, with many mantissas.

    Points are grouped by the smallest D that holds their sums. Before each
    group the new D is committed with the samples paused, and one empty
    update under the old D follows, at whose end the front takes the new D.
    """
    per_position = case.get("per_position", 24)
    groups = {}
    for position in range(4, 30):
        low = 1 << position
        high = min((1 << (position + 1)) - 1, 4 * 4096 * 65535)
        for index in range(per_position):
            sigma = low if index == 0 else high if index == 1 else int(rng.integers(low, high + 1))
            spu = 1
            while sigma > 4 * spu * 65535:
                spu *= 2
            groups.setdefault(spu, []).append(sigma)

    lines = ["loop reset SIG_MIN=16 TICK_TO=0xFFFFFF TLM_EN=1", "commit", "qd_keep",
             "interval 128", "start 3000", "const 0 0 0 0 1", "qd_wait 100000"]
    spu_now = 1
    for spu in sorted(groups):
        if spu != spu_now:
            lines += [f"set SPU={spu - 1}", "commit",
                      f"interval {max(1, -(-128 // spu_now))}",
                      f"const 0 0 0 0 {spu_now}", "qd_wait 100000", "wait 200"]
            spu_now = spu
        lines += [f"interval {max(1, -(-128 // spu))}", f"spu {spu}"]
        samples = []
        for number, sigma in enumerate(groups[spu]):
            kind = number % 6
            if kind == 0:
                shares = [1, 0, 0, 0]
            elif kind == 1:
                shares = [0, 1, 1, 0]
            elif kind == 2:
                shares = [0, 0, 1, 1]
            else:
                shares = rng.random(4)
            shares = np.array(shares, dtype=float)
            quads = np.floor(shares / shares.sum() * sigma).astype(np.int64)
            quads[int(np.argmax(shares))] += sigma - quads.sum()
            if quads.max() > spu * 65535:
                quads = np.full(4, sigma // 4, dtype=np.int64)
                quads[0] += sigma - quads.sum()
            samples.extend(split(quads, spu))
        path = os.path.join(scenario.out_dir, f"samples_{spu}.txt")
        with open(path, "w", encoding="utf-8") as handle:
            for a, b, c, d, count in samples:
                handle.write(f"{a} {b} {c} {d} {count}\n")
        total = sum(sample[4] for sample in samples) * max(1, -(-128 // spu))
        lines += [f"qd_file {path}", f"qd_wait {total + 1000}", "wait 200"]
    lines.append("check_ratio 2.0 16")
    return lines


def split(quads, spu):
    """Samples of one update whose sums are quads, as runs of equal samples."""
    runs = []
    base = [int(q) // spu for q in quads]
    extra = [int(q) % spu for q in quads]
    # samples 0 .. extra-1 of each quadrant carry one more count
    cuts = sorted(set([0, spu] + [e for e in extra if 0 < e < spu]))
    for start, stop in zip(cuts[:-1], cuts[1:]):
        values = [base[q] + (1 if start < extra[q] else 0) for q in range(4)]
        runs.append((*values, stop - start))
    return runs


def random_settings(rng, full):
    """A legal loop set drawn around the reference, as field settings."""
    pick = lambda low, high: int(rng.integers(low, high + 1))
    spu = int(rng.choice([0, 0, 1, 3]))
    settings = [f"SPU={spu}", f"TICK_TO={pick(0, 1200)}"]
    for quad in "ABCD":
        settings.append(f"DARK_{quad}={pick(0, 300) * (spu + 1)}")
    settings += [f"SIG_MIN={pick(0, 20000) * (spu + 1)}", f"ACQ_THR={pick(0, 90000) * (spu + 1)}",
                 f"SP_X={pick(-3000, 3000)}", f"SP_Y={pick(-3000, 3000)}",
                 f"INT_DB={pick(0, 400)}", f"DAC_OFFSET={pick(0, 1)}", f"OFF_K={pick(0, 15)}",
                 f"OFF_DEC={pick(0, 3)}", f"TLM_DEC={pick(0, 2)}",
                 f"TLM_EN={int(rng.random() < 0.85)}", f"STAT_W={pick(0, 20)}"]
    for axis in "XY":
        low = pick(-32768, 2000)
        high = pick(-2000, 32767) if rng.random() < 0.9 else pick(-32768, low)
        settings += [f"LO_{axis}={low}", f"HI_{axis}={high}", f"PARK_{axis}={pick(-3000, 3000)}",
                     f"SCAN_C{axis}={pick(-3000, 3000)}"]
    settings += [f"SLEW={int(rng.choice([0, pick(1, 300), pick(300, 6000), 65535]))}",
                 f"SCAN_STEP={pick(0, 2000)}", f"SCAN_RINGS={pick(0, 3)}",
                 f"SCAN_RESTART={pick(0, 1)}", f"HOLD_TO_SCAN={pick(0, 1)}",
                 f"SCAN_DWELL={pick(0, 6)}", f"ACQ_N={pick(0, 5)}", f"LOS_N={pick(0, 6)}",
                 f"HOLD_MAX={pick(0, 30)}"]
    if full:
        settings.append(f"MAT00={pick(-200000, 0)}")
        settings.append(f"MAT11={pick(-200000, 0)}")
        settings.append(f"MAT01={pick(-20000, 20000)}")
        settings.append(f"MAT10={pick(-20000, 20000)}")
        for axis in "XY":
            for section in range(4):
                settings.append(f"SHIFT_{axis}{section}={pick(0, 7)}")
                settings.append(f"BYPASS_{axis}{section}={int(rng.random() < 0.3)}")
                settings.append(f"INTEG_{axis}{section}={int(rng.random() < 0.3)}")
                for coef in COEF_NAMES:
                    settings.append(f"{coef}_{axis}{section}={pick(-(1 << 23), (1 << 23) - 1)}")
    return settings, spu + 1


def random_steps(case, scenario, rng):
    """Random loop sets, samples, host requests, commits and resets."""
    pick = lambda low, high: int(rng.integers(low, high + 1))
    settings, spu = random_settings(rng, True)
    lines = ["loop ref " + " ".join(settings), "commit", f"spu {spu}",
             f"interval {max(1, 130 // spu)}", "start 2000"]
    for phase in range(case.get("phases", 14)):
        updates = pick(4, 30)
        choice = rng.random()
        if choice < 0.55:
            lines.append(f"spot {rng.uniform(-1.5, 1.5):.3f} {rng.uniform(-1.5, 1.5):.3f} "
                         f"{updates * spu} {rng.uniform(5000, 120000):.0f}")
        elif choice < 0.7:
            lines.append(f"dark {updates * spu}")
        elif choice < 0.8:
            lines.append(f"gap {updates * spu}")
        else:
            lines.append(f"interval {int(rng.choice([max(1, 40 // spu), max(1, 64 // spu)]))}")
            lines.append(f"spot 0.2 -0.1 {updates * spu}")
            lines.append(f"interval {max(1, 130 // spu)}")
        lines.append(f"ready {int(rng.choice([1000, 700, 300, 50]))}")
        for action in range(pick(1, 4)):
            lines.append(f"wait {pick(0, 1500)}")
            kind = rng.random()
            if kind < 0.3:
                lines.append(f"mode {pick(0, 5)}")
            elif kind < 0.4:
                lines.append(f"open {pick(-40000, 40000) & 0xFFFF} {pick(-40000, 40000) & 0xFFFF}")
            elif kind < 0.55:
                changed, spu_next = random_settings(rng, rng.random() < 0.3)
                changed = [item for item in changed if rng.random() < 0.3 and
                           not item.startswith("SPU=")]
                lines += ["set " + " ".join(changed), "commit"] if changed else []
            elif kind < 0.65:
                lines.append("clear")
            elif kind < 0.7:
                lines.append(f"irq {pick(0, 255)}")
            elif kind < 0.75:
                lines.append("counters_clear")
            elif kind < 0.82:
                lines.append("srst")
            elif kind < 0.87:
                lines += ["hold 1", f"wait {pick(100, 3000)}", "hold 0"]
            elif kind < 0.9:
                lines += [f"rst {pick(1, 20)}", "loop ref " + " ".join(settings), "commit"]
        lines.append(f"qd_wait {updates * spu * 200 + 10000}")
    lines += ["ready 1000", "hold 0"]
    return lines


def aligned_steps(case, scenario, rng):
    """Random host actions placed on the cycles around updates.

    The cycles are those of the updates as first laid out. A soft reset or a
    commit of another D moves the update boundaries, after which the actions
    fall near them rather than on them.
    """
    pick = lambda low, high: int(rng.integers(low, high + 1))
    choices = case.get("spu_choices", [1])
    spu = int(rng.choice(choices))
    settings, _ = random_settings(rng, rng.random() < 0.5)
    interval = int(rng.choice([100, 128, 129, 150, 200])) // spu
    settings = [item for item in settings if not item.startswith(("SPU=", "TICK_TO="))]
    settings += [f"SPU={spu - 1}", f"TICK_TO={pick(128, 260) * spu}"]
    updates = case.get("updates", 300)
    # The first update is accumulated under the reset set, at D = 1
    lines = ["loop ref " + " ".join(settings), "commit", f"interval {interval}", f"spu {spu}",
             "start 2000", "spot 0 0 1", f"rebase {2000 + interval}"]
    left = updates * spu
    while left > 0:
        count = min(left, pick(3, 40) * spu)
        if rng.random() < 0.7:
            lines.append(f"spot {rng.uniform(-1.5, 1.5):.3f} {rng.uniform(-1.5, 1.5):.3f} {count} "
                         f"{rng.uniform(5000, 120000) / spu:.0f}")
        else:
            lines.append(f"dark {count}")
        left -= count
    lines.append(f"ready {int(rng.choice([1000, 600, 200]))}")
    update = 3
    offsets = [-2, -1, 0, 1, 2, 3, 59, 60, 61, 62, 63, 64]
    while True:
        update += pick(2, 8)
        if update >= updates - 5:
            break
        offset = int(rng.choice([o for o in offsets if o < interval - 4]))
        kind = rng.random()
        if kind < 0.3:
            changed, _ = random_settings(rng, rng.random() < 0.2)
            changed = [item for item in changed if rng.random() < 0.25 and
                       not item.startswith(("SPU=", "TICK_TO="))]
            if len(choices) > 1 and rng.random() < 0.3:
                changed.append(f"SPU={int(rng.choice(choices)) - 1}")
            lines += (["set " + " ".join(changed)] if changed else []) + \
                     [f"@{update}{offset:+d} commit now"]
        elif kind < 0.6:
            lines.append(f"@{update}{offset:+d} mode {pick(0, 4)} now")
        elif kind < 0.7:
            lines.append(f"@{update}{offset:+d} open {pick(-40000, 40000)} {pick(-40000, 40000)}")
        elif kind < 0.8:
            lines.append(f"@{update}{offset:+d} wr1 008 00000002 0 f")
        elif kind < 0.88:
            lines.append(f"@{update}{offset:+d} clear")
        elif kind < 0.94:
            lines.append(f"@{update}{offset:+d} irq {pick(0, 255)}")
        else:
            lines += [f"@{update}{offset:+d} rst {pick(1, 3)}", "loop ref " + " ".join(settings),
                      "commit"]
            update += 3
    lines += ["qd_wait 200000", "ready 1000"]
    return lines


# -----------------------------------------------------------------------------
# Plant check
# -----------------------------------------------------------------------------
PHI_LIMIT = 1e-7


def check_phi(path):
    """Largest error of the plant's normal distribution against SciPy."""
    from scipy.special import ndtr
    values = np.loadtxt(path)
    if values.ndim != 2 or values.shape[0] < 1000:
        print(f"{path}: too few points")
        return 1
    error = np.abs(values[:, 1] - ndtr(values[:, 0]))
    worst = int(np.argmax(error))
    passed = error[worst] <= PHI_LIMIT
    print(f"RESULT plant-phi max_error {error[worst]:.3g} at {values[worst, 0]:g} sigma over "
          f"{values.shape[0]} points limit {PHI_LIMIT:g} {'pass' if passed else 'FAIL'}")
    return 0 if passed else 1


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case")
    parser.add_argument("--reference")
    parser.add_argument("--out")
    parser.add_argument("--seed", help="sequence name that replaces the case's seed")
    parser.add_argument("--check-phi", metavar="DUMP",
                        help="compare the plant's normal distribution dump with SciPy")
    args = parser.parse_args()
    if args.check_phi:
        sys.exit(check_phi(args.check_phi))
    if not (args.case and args.reference and args.out):
        parser.error("--case, --reference and --out are needed")

    with open(args.case, encoding="utf-8") as handle:
        case = json.load(handle)
    os.makedirs(args.out, exist_ok=True)
    reference = load_reference(args.reference) if os.path.exists(args.reference) else None

    scenario = Scenario(args.out, reference)
    name = case.get("name", os.path.splitext(os.path.basename(args.case))[0])
    if args.seed:
        case["seed"] = args.seed
        name = args.seed
    rng = np.random.default_rng(seed_of(case.get("seed", name)))

    # sink
    sink = case.get("sink", {})
    scenario.emit(f"sink_seed {seed_of(sink.get('seed', name)) % 2**31 + 1}")
    scenario.emit(f"ready {sink.get('ready', 1000)}")

    # plant
    plant = case.get("plant")
    if plant is not None:
        if reference is None:
            sys.exit(f"{args.reference} is missing, and the plant needs its matrices")
        plant_path = os.path.join(args.out, "mirror.txt")
        write_plant(reference[1], plant_path)
        scenario.emit(f"plant_matrices {plant_path}")
        updates = plant["updates"]
        if plant.get("noise", True):
            noise_path = os.path.join(args.out, "noise.txt")
            write_noise(plant.get("noise_name", f"{name}-noise"),
                        updates * plant.get("spu", 1), noise_path)
            scenario.emit(f"plant_noise {noise_path}")
        else:
            scenario.emit("plant_set shot 0")
            scenario.emit("plant_set electronic 0")
        dist = plant.get("disturbance")
        if dist is not None:
            dist_path = os.path.join(args.out, "disturbance.txt")
            np.savetxt(dist_path, disturbance(dist, updates), fmt="%.9f")
            scenario.emit(f"plant_dist {dist_path}")
        for key in ("signal", "background", "electronic", "window", "dac_offset"):
            if key in plant:
                scenario.emit(f"plant_set {key} {plant[key]}")
        scenario.emit(f"plant_log {os.path.join(args.out, 'plant.log')}")

    steps = list(case.get("steps", []))
    generators = {"ratio": ratio_steps, "regs-map": regs_steps, "regs-strobes": regs_steps,
                  "regs-responses": regs_steps, "random": random_steps,
                  "aligned": aligned_steps}
    generator = case.get("generator")
    if generator:
        if generator not in generators:
            sys.exit(f"unknown generator {generator}")
        steps = generators[generator](case, scenario, rng) + steps
    for text in steps:
        scenario.step(text.replace("{out}", args.out))
    if not any(line.startswith("finish") for line in scenario.lines):
        scenario.emit(f"finish {case.get('finish_gap', 128)}")

    with open(os.path.join(args.out, "commands.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(scenario.lines) + "\n")
    with open(os.path.join(args.out, "plusargs.txt"), "w", encoding="utf-8") as handle:
        handle.write(f"+max_cycles={case.get('max_cycles', 1_000_000)}\n")


if __name__ == "__main__":
    main()
