#!/usr/bin/env python3
# =============================================================================
# gen_fpc_ref.py : reference fine-pointing controller and plant matrices
# =============================================================================
"""Writes the reference controller of the fine-pointing loop.

The plant file gives the mirror, the spot and the update rate. The output
file is JSON with these members:

  generated_by    "tools/gen_fpc_ref.py"
  plant           the plant file as read
  plant_discrete  update_rate_hz, Ad (2x2), Bd (2x1), C (1x2) and D (1x1) of
                  one mirror axis, zero-order hold over one update, state in
                  drive LSB. x[n+1] = Ad x[n] + Bd w[n], where w[n] is the
                  drive applied during update n, which is the word issued on
                  update n - 1. The deflection seen by update n is C x[n],
                  in drive LSB, and the spot moves by 1/256 sigma a drive LSB
  sensor_gain     error LSB per drive LSB at the center, 32768 * 2 phi(0) / 256
  registers       list of {name, address, value}, the loop set register words
                  in write order, value being the 32-bit word to write
  fields          the same values as signed numbers, by field name, and
                  INT_DB_HALF_LSB, a deadband of half a drive LSB of spot
                  motion for the settling tests
  sections        per section: role, shift, bypass, integrator, the
                  quantized b0, b1, b2, a1 and a2, and the designed floats
  predicted       figures of the loop with the quantized coefficients:
                  crossover_hz, phase_margin_deg, gain_margin_db,
                  loop_gain_db and attenuation_db at 10 Hz and 100 Hz

Both axes carry the same controller. The attenuation is |1 + L| at the
frequency, L being the loop gain with the one-update delay, so it is the
ratio of a disturbance tone to the residual spot position.
"""

import argparse
import json
import math
import sys

import numpy as np
from scipy import signal

# -----------------------------------------------------------------------------
# Design choices
# -----------------------------------------------------------------------------
CROSSOVER_HZ  = 800.0
LAG_ZERO_HZ   = 400.0
LAG_POLE_HZ   = 15.0
LEAD_CENTER   = 1.5
LEAD_RATIO    = 3.0
NOTCH_DEPTH   = 1.0
NOTCH_DAMPING = 0.7

COEF_BITS   = 24
SECT_BASE   = 15
MAT_SHIFT   = 15
DRIVE_SHIFT = 8

LIMIT       = 32000
SLEW        = 4096
TICK_TO     = 512
DARK        = 200
SIG_MIN     = 10000
ACQ_THR     = 50000
SCAN_STEP   = 384
SCAN_RINGS  = 8
SCAN_DWELL  = 130
ACQ_N       = 4
LOS_N       = 8
HOLD_MAX    = 400
OFF_K       = 6
STAT_W      = 10

# -----------------------------------------------------------------------------
# Register map of the loop set
# -----------------------------------------------------------------------------
SPU, TICK_TO_REG, DARK_A = 0x100, 0x104, 0x108
SIG_MIN_REG, ACQ_THR_REG, SETPOINT = 0x118, 0x11C, 0x120
MAT00, INT_DB, OUT_CFG = 0x124, 0x134, 0x138
LIMIT_X, LIMIT_Y, SLEW_REG, PARK = 0x13C, 0x140, 0x144, 0x148
SCAN_CTR, SCAN_CFG, DWELL_ACQ, LOS_HOLD = 0x14C, 0x150, 0x154, 0x158
SECT_X, SECT_Y, COEF_BASE = 0x15C, 0x160, 0x200


def word(value, bits):
    return value & ((1 << bits) - 1)


def digits(values):
    # Floats are cut to 12 digits so that the check against the committed
    # file does not trip on the last bits of another machine's LAPACK.
    return np.vectorize(lambda value: float(f"{value:.12g}"))(np.asarray(values, dtype=float)).tolist()


# -----------------------------------------------------------------------------
# Plant
# -----------------------------------------------------------------------------
def plant_discrete(plant):
    rate = plant["update_rate_hz"]
    mirror = plant["mirror"]
    omega = 2 * math.pi * mirror["resonance_hz"]
    zeta = mirror["damping"]
    a = np.array([[0.0, 1.0], [-omega ** 2, -2 * zeta * omega]])
    b = np.array([[0.0], [mirror["dc_gain"] * omega ** 2]])
    c = np.array([[1.0, 0.0]])
    d = np.array([[0.0]])
    ad, bd, cd, dd, _ = signal.cont2discrete((a, b, c, d), 1.0 / rate, method="zoh")
    return ad, bd, cd, dd


def plant_response(ad, bd, cd, z):
    eye = np.eye(2)
    return np.array([(cd @ np.linalg.solve(zz * eye - ad, bd))[0, 0] for zz in z])


def sensor_gain(plant):
    phi0 = 1 / math.sqrt(2 * math.pi)
    return 32768 * 2 * phi0 / plant["spot"]["drive_lsb_per_sigma"]


# -----------------------------------------------------------------------------
# Sections
# -----------------------------------------------------------------------------
def bilinear(num, den, rate, warp_hz=None):
    if warp_hz is None:
        return signal.bilinear(num, den, fs=rate)
    omega = 2 * math.pi * warp_hz
    scale = omega / math.tan(omega / (2 * rate)) / 2
    return signal.bilinear(num, den, fs=scale)


def pad(num, den):
    num = list(num) + [0.0] * (3 - len(num))
    den = list(den) + [0.0] * (3 - len(den))
    return [num[0] / den[0], num[1] / den[0], num[2] / den[0]], [den[1] / den[0], den[2] / den[0]]


def design_sections(rate):
    ts = 1.0 / rate
    sections = []

    # integrator
    gain = 2 * math.pi * CROSSOVER_HZ * ts
    sections.append(("integrator", [gain, 0.0, 0.0], [-1.0, 0.0]))

    # PI zero with a leaky pole
    zero = 2 * math.pi * LAG_ZERO_HZ
    pole = 2 * math.pi * LAG_POLE_HZ
    num, den = bilinear([1.0, zero], [1.0, pole], rate, LAG_ZERO_HZ)
    sections.append(("pi", *pad(num, den)))

    # lead, unity gain at its center
    center = 2 * math.pi * CROSSOVER_HZ * LEAD_CENTER
    lead_zero = center / math.sqrt(LEAD_RATIO)
    lead_pole = center * math.sqrt(LEAD_RATIO)
    num, den = bilinear([1.0 / lead_zero, 1.0], [1.0 / lead_pole, 1.0], rate,
                        CROSSOVER_HZ * LEAD_CENTER)
    num = np.asarray(num) / math.sqrt(LEAD_RATIO)
    sections.append(("lead", *pad(num, den)))
    return sections


def notch_section(plant, rate):
    mirror = plant["mirror"]
    omega = 2 * math.pi * mirror["resonance_hz"]
    zeta_zero = mirror["damping"] * NOTCH_DEPTH
    num = [1.0, 2 * zeta_zero * omega, omega ** 2]
    den = [1.0, 2 * NOTCH_DAMPING * omega, omega ** 2]
    num, den = bilinear(num, den, rate, mirror["resonance_hz"])
    return ("notch", *pad(num, den))


def quantize(section):
    role, num, den = section
    floats = list(num) + list(den)
    limit = 1 << (COEF_BITS - 1)
    for shift in range(7, -1, -1):
        scale = 1 << (SECT_BASE + shift)
        coefs = [int(round(value * scale)) for value in floats]
        if all(-limit <= value < limit for value in coefs):
            return {"role": role, "shift": shift, "bypass": 0,
                    "integrator": int(role == "integrator"),
                    "coefficients": coefs, "designed": digits(floats)}
    sys.exit(f"gen_fpc_ref: section {role} does not fit {COEF_BITS} bits")


def section_response(section, z):
    scale = float(1 << (SECT_BASE + section["shift"]))
    b0, b1, b2, a1, a2 = (value / scale for value in section["coefficients"])
    zi = 1 / z
    return (b0 + b1 * zi + b2 * zi ** 2) / (1 + a1 * zi + a2 * zi ** 2)


# -----------------------------------------------------------------------------
# Loop figures
# -----------------------------------------------------------------------------
def loop_gain(freqs, rate, sections, matrix, plant_mats, gain):
    z = np.exp(2j * np.pi * np.asarray(freqs, dtype=float) / rate)
    cascade = np.ones_like(z)
    for section in sections:
        cascade = cascade * section_response(section, z)
    control = matrix / float(1 << MAT_SHIFT) * cascade / float(1 << DRIVE_SHIFT)
    ad, bd, cd, _ = plant_mats
    return -gain * control * plant_response(ad, bd, cd, z) / z


def margins(freqs, loop):
    magnitude = np.abs(loop)
    phase = np.unwrap(np.angle(loop))
    above = np.nonzero(magnitude < 1.0)[0]
    cross = int(above[0])
    fraction = math.log(magnitude[cross - 1]) / (math.log(magnitude[cross - 1]) - math.log(magnitude[cross]))
    crossover = freqs[cross - 1] * (freqs[cross] / freqs[cross - 1]) ** fraction
    phase_c = phase[cross - 1] + fraction * (phase[cross] - phase[cross - 1])
    phase_margin = 180.0 + math.degrees(phase_c) % 360.0 - 360.0 * (math.degrees(phase_c) % 360.0 > 180.0)

    # gain margin at every -180 degree crossing
    gain_margin = math.inf
    wrapped = (np.degrees(phase) + 180.0) / 360.0
    turns = np.floor(wrapped)
    for index in np.nonzero(np.diff(turns))[0]:
        gain_margin = min(gain_margin, -20 * math.log10(magnitude[index + 1]))
    return crossover, phase_margin, gain_margin


def design(plant):
    rate = plant["update_rate_hz"]
    mats = plant_discrete(plant)
    gain = sensor_gain(plant)
    sections = [quantize(s) for s in design_sections(rate) + [notch_section(plant, rate)]]

    # matrix entry that puts the crossover on target
    probe = loop_gain([CROSSOVER_HZ], rate, sections, -(1 << MAT_SHIFT), mats, gain)
    matrix = -int(round((1 << MAT_SHIFT) / abs(probe[0])))
    freqs = np.geomspace(1.0, rate / 2 * 0.999, 20000)
    loop = loop_gain(freqs, rate, sections, matrix, mats, gain)
    crossover, phase_margin, gain_margin = margins(freqs, loop)

    spot = loop_gain([10.0, 100.0], rate, sections, matrix, mats, gain)
    predicted = {
        "crossover_hz":     round(crossover, 1),
        "phase_margin_deg": round(phase_margin, 1),
        "gain_margin_db":   round(gain_margin, 1),
        "loop_gain_db":     {"10": round(20 * math.log10(abs(spot[0])), 1),
                             "100": round(20 * math.log10(abs(spot[1])), 1)},
        "attenuation_db":   {"10": round(20 * math.log10(abs(1 + spot[0])), 1),
                             "100": round(20 * math.log10(abs(1 + spot[1])), 1)},
    }
    return mats, gain, sections, matrix, predicted


# -----------------------------------------------------------------------------
# Register words
# -----------------------------------------------------------------------------
def register_words(plant, gain, sections, matrix):
    spu = plant["samples_per_update"] - 1
    # The reference runs without a deadband, because the residual of a
    # rejected 10 Hz tone lies below half a drive LSB. The deadband of half a
    # drive LSB of spot motion, in data units of u, is given for the settling
    # tests.
    int_db = 0
    int_db_half = int(round(0.5 * gain * abs(matrix) / (1 << MAT_SHIFT)))
    fields = {
        "SPU": spu, "TICK_TO": TICK_TO, "DARK": DARK * (spu + 1),
        "SIG_MIN": SIG_MIN, "ACQ_THR": ACQ_THR, "SP_X": 0, "SP_Y": 0,
        "MAT00": matrix, "MAT01": 0, "MAT10": 0, "MAT11": matrix, "INT_DB": int_db, "INT_DB_HALF_LSB": int_db_half,
        "DAC_OFFSET": 0, "OFF_K": OFF_K, "OFF_DEC": 0, "TLM_DEC": 0, "TLM_EN": 1,
        "STAT_W": STAT_W, "LO": -LIMIT, "HI": LIMIT, "SLEW": SLEW, "PARK_X": 0, "PARK_Y": 0,
        "SCAN_CX": 0, "SCAN_CY": 0, "SCAN_STEP": SCAN_STEP, "SCAN_RINGS": SCAN_RINGS,
        "SCAN_RESTART": 1, "HOLD_TO_SCAN": 1, "SCAN_DWELL": SCAN_DWELL, "ACQ_N": ACQ_N,
        "LOS_N": LOS_N, "HOLD_MAX": HOLD_MAX,
    }
    limit = word(fields["LO"], 16) | word(fields["HI"], 16) << 16
    sect = 0
    for index, section in enumerate(sections):
        sect |= (section["shift"] | section["bypass"] << 3 | section["integrator"] << 4) << (8 * index)
    regs = [
        ("SPU", SPU, spu),
        ("TICK_TO", TICK_TO_REG, TICK_TO),
        ("DARK_A", DARK_A, fields["DARK"]),
        ("DARK_B", DARK_A + 4, fields["DARK"]),
        ("DARK_C", DARK_A + 8, fields["DARK"]),
        ("DARK_D", DARK_A + 12, fields["DARK"]),
        ("SIG_MIN", SIG_MIN_REG, SIG_MIN),
        ("ACQ_THR", ACQ_THR_REG, ACQ_THR),
        ("SETPOINT", SETPOINT, 0),
        ("MAT00", MAT00, word(matrix, 24)),
        ("MAT01", MAT00 + 4, 0),
        ("MAT10", MAT00 + 8, 0),
        ("MAT11", MAT00 + 12, word(matrix, 24)),
        ("INT_DB", INT_DB, int_db),
        ("OUT_CFG", OUT_CFG, OFF_K << 8 | 1 << 20 | STAT_W << 24),
        ("LIMIT_X", LIMIT_X, limit),
        ("LIMIT_Y", LIMIT_Y, limit),
        ("SLEW", SLEW_REG, SLEW),
        ("PARK", PARK, 0),
        ("SCAN_CTR", SCAN_CTR, 0),
        ("SCAN_CFG", SCAN_CFG, SCAN_STEP | SCAN_RINGS << 16 | 1 << 24 | 1 << 25),
        ("DWELL_ACQ", DWELL_ACQ, SCAN_DWELL | ACQ_N << 16),
        ("LOS_HOLD", LOS_HOLD, LOS_N | HOLD_MAX << 16),
        ("SECT_X", SECT_X, sect),
        ("SECT_Y", SECT_Y, sect),
    ]
    for axis in range(2):
        for index, section in enumerate(sections):
            for coef, value in enumerate(section["coefficients"]):
                address = COEF_BASE + 0x80 * axis + 0x20 * index + 4 * coef
                name = f"COEF_{'XY'[axis]}{index}_{('B0', 'B1', 'B2', 'A1', 'A2')[coef]}"
                regs.append((name, address, word(value, 24)))
    registers = [{"name": name, "address": address, "value": value} for name, address, value in regs]
    return registers, fields


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--plant", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    with open(args.plant, encoding="utf-8") as handle:
        plant = json.load(handle)
    mats, gain, sections, matrix, predicted = design(plant)
    registers, fields = register_words(plant, gain, sections, matrix)
    ad, bd, cd, dd = mats
    result = {
        "generated_by": "tools/gen_fpc_ref.py",
        "plant": plant,
        "plant_discrete": {
            "update_rate_hz": plant["update_rate_hz"],
            "Ad": digits(ad), "Bd": digits(bd), "C": digits(cd), "D": digits(dd),
        },
        "sensor_gain": digits(gain),
        "registers": registers,
        "fields": fields,
        "sections": sections,
        "predicted": predicted,
    }
    with open(args.out, "w", encoding="utf-8") as handle:
        json.dump(result, handle, indent=2)
        handle.write("\n")
    print(f"gen_fpc_ref: crossover {predicted['crossover_hz']} Hz, "
          f"phase margin {predicted['phase_margin_deg']} deg, gain margin {predicted['gain_margin_db']} dB, "
          f"attenuation {predicted['attenuation_db']['10']} dB at 10 Hz, "
          f"{predicted['attenuation_db']['100']} dB at 100 Hz")


if __name__ == "__main__":
    main()
