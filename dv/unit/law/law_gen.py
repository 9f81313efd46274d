#!/usr/bin/env python3
# =============================================================================
# law_gen.py : control law stimulus and expected words
# =============================================================================
"""Writes random loop sets, plans and centroids for the law testbench with the
reference's results, and fails when a run misses a corner case."""

import argparse
import os
import random
import sys

from law_ref import NUM_AXES, NUM_SECTIONS, Events, LawRef, sat

TARGET_CODE = {"given": 0, "law": 1, "last": 2}

# Every run must reach these, each at least this often
REQUIRED = {
    "u_sat": 5, "y_sat": 20, "v_sat": 20, "deadband_zero": 20, "windup_hi": 5,
    "windup_lo": 5, "integ_pass": 20, "shift0": 20, "shift7": 20,
    "a1_near_m2": 20, "bypass": 20, "load": 5, "slewed": 20, "clamped": 20,
    "lo_above_hi": 5, "clamp_past_slew": 5, "slew_zero": 5, "srst": 2,
    "hard_reset": 1, "target_law": 50, "target_last": 20, "target_given": 20,
}


def hexw(value, bits):
    return "%x" % (value & ((1 << bits) - 1))


def rand_signed(rng, bits):
    return rng.randint(-(1 << (bits - 1)), (1 << (bits - 1)) - 1)


# -----------------------------------------------------------------------------
# Loop sets
# -----------------------------------------------------------------------------
def section_filter(rng, style):
    """A section as (shift, bypass, integ) and (b0, b1, b2, a1, a2)."""
    if style == "wild":
        shift = rng.choice([0, 7, rng.randint(0, 7)])
        coef = tuple(rand_signed(rng, 24) for _ in range(5))
        return (shift, rng.random() < 0.2, rng.random() < 0.3), coef
    if style == "integrator":
        shift = rng.choice([0, 3, 7, rng.randint(0, 7)])
        one = 1 << (15 + shift)
        gain = rng.randint(1, min(one, (1 << 23) - 1))
        a1 = -one if one <= (1 << 23) else -(1 << 23)
        return (shift, False, True), (gain, 0, 0, a1, 0)
    if style == "resonator":
        # Poles close to z = 1, so a1 sits near -2 at shift 7
        shift = 7
        a1 = -(1 << 23) + rng.randint(0, 4096)
        a2 = (1 << 22) - rng.randint(0, 4096)
        b0 = rng.randint(-4096, 4096)
        return (shift, False, rng.random() < 0.3), (b0, rng.randint(-4096, 4096), 0, a1, a2)
    if style == "lowpass":
        shift = rng.randint(0, 7)
        one = 1 << (15 + shift)
        pole = rng.uniform(0.0, 0.95)
        gain = int((1 - pole) * one) & 0x7FFFFF
        a1 = max(-(1 << 23), -int(pole * one))
        return (shift, False, False), (gain, 0, 0, a1, 0)
    # gain
    shift = rng.choice([0, 7, rng.randint(0, 7)])
    return (shift, False, rng.random() < 0.2), (rand_signed(rng, 24), 0, 0, 0, 0)


def make_cfg(rng, old=None):
    cfg = {} if old is None else dict(old)
    wild = rng.random() < 0.3
    if old is None or rng.random() < 0.7:
        cfg["setpoint"] = [rng.choice([0, rand_signed(rng, 16), rng.randint(-300, 300)])
                           for _ in range(NUM_AXES)]
        kind = rng.random()
        if kind < 0.3:
            cfg["matrix"] = [[1 << 15, 0], [0, 1 << 15]]
        elif kind < 0.6 or wild:
            cfg["matrix"] = [[rand_signed(rng, 24) for _ in range(2)] for _ in range(2)]
        else:
            cfg["matrix"] = [[rng.randint(-(1 << 17), 1 << 17) for _ in range(2)]
                             for _ in range(2)]
        cfg["int_db"] = rng.choice([0, rng.randint(0, 64), rng.randint(0, 0xFFFF)])
    if old is None or rng.random() < 0.6:
        styles = ["wild"] * 4 if wild else None
        cfg["sect"], cfg["coef"] = [], []
        for _ in range(NUM_AXES):
            sects, coefs = [], []
            for k in range(NUM_SECTIONS):
                style = styles[k] if styles else rng.choice(
                    ["integrator", "resonator", "lowpass", "gain", "wild"])
                sect, coef = section_filter(rng, style)
                if rng.random() < 0.15:
                    sect = (sect[0], True, sect[2])
                sects.append(sect)
                coefs.append(coef)
            cfg["sect"].append(sects)
            cfg["coef"].append(coefs)
    if old is None or rng.random() < 0.5:
        limits = []
        for _ in range(NUM_AXES):
            kind = rng.random()
            if kind < 0.2:
                limits.append((-32768, 32767))
            elif kind < 0.3:
                a, b = sorted([rand_signed(rng, 16), rand_signed(rng, 16)])
                limits.append((b, a) if a != b else (a, a - 1 if a > -32768 else a))
            elif kind < 0.65:
                a, b = sorted([rng.randint(-3000, 3000), rng.randint(-3000, 3000)])
                limits.append((a, b))
            else:
                a, b = sorted([rand_signed(rng, 16), rand_signed(rng, 16)])
                limits.append((a, b))
        cfg["limit"] = limits
        cfg["slew"] = rng.choice([0, 0xFFFF, rng.randint(1, 64), rng.randint(0, 0xFFFF),
                                  rng.randint(100, 3000)])
    return cfg


def write_cfg(out, cfg):
    fields = [hexw(cfg["setpoint"][0], 16), hexw(cfg["setpoint"][1], 16)]
    fields += [hexw(cfg["matrix"][r][c], 24) for r in range(2) for c in range(2)]
    fields.append(hexw(cfg["int_db"], 16))
    for axis in range(NUM_AXES):
        fields += [hexw(cfg["limit"][axis][0], 16), hexw(cfg["limit"][axis][1], 16)]
    fields.append(hexw(cfg["slew"], 16))
    out.write("C " + " ".join(fields) + "\n")
    for axis in range(NUM_AXES):
        for k in range(NUM_SECTIONS):
            shift, bypass, integ = cfg["sect"][axis][k]
            coef = cfg["coef"][axis][k]
            out.write("S %d %d %d %d %d %s\n" % (axis, k, shift, int(bypass), int(integ),
                                                 " ".join(hexw(c, 24) for c in coef)))


# -----------------------------------------------------------------------------
# Plans and centroids
# -----------------------------------------------------------------------------
def make_plan(rng, law_v):
    kind = rng.random()
    if kind < 0.6:
        target = "law"
        run = rng.random() < 0.85
    elif kind < 0.8:
        target = "last"
        run = rng.random() < 0.1
    else:
        target = "given"
        run = rng.random() < 0.1
    load = rng.random() < 0.03
    given = []
    for axis in range(NUM_AXES):
        if rng.random() < 0.5:
            given.append(rand_signed(rng, 16))
        else:
            given.append(sat(law_v[axis] + rng.randint(-500, 500), 16))
    return {"run": run, "load": load, "target": target, "given": given}


def make_error(rng, scale):
    kind = rng.random()
    if kind < 0.05:
        return rng.choice([-32768, 32767])
    if kind < 0.2:
        return rand_signed(rng, 16)
    return sat(int(rng.gauss(0, scale)), 16)


def generate(seed, ticks, path):
    rng = random.Random(seed)
    events = Events()
    ref = LawRef(events)
    cfg = make_cfg(rng)
    scale = 50
    count = 0
    with open(path, "w") as out:
        write_cfg(out, cfg)
        for _ in range(ticks):
            roll = rng.random()
            if roll < 0.03:
                cfg = make_cfg(rng, cfg)
                write_cfg(out, cfg)
                scale = rng.choice([0, 2, 20, 200, 3000])
            elif roll < 0.035:
                ref.clear_states()
                events.hit("srst")
                out.write("Z\n")
            elif roll < 0.0365:
                ref.hard_reset()
                events.hit("hard_reset")
                out.write("R\n")
            plan = make_plan(rng, ref.v)
            events.hit("target_" + plan["target"])
            ex = make_error(rng, scale)
            ey = make_error(rng, scale)
            result = ref.tick(cfg, plan, ex, ey)
            gap = rng.choice([0, 0, 1, rng.randint(0, 40)])
            fields = [str(gap), hexw(ex, 16), hexw(ey, 16), str(int(plan["run"])),
                      str(int(plan["load"])), str(TARGET_CODE[plan["target"]]),
                      hexw(plan["given"][0], 16), hexw(plan["given"][1], 16)]
            fields += [hexw(w, 16) for w in result["word"]]
            fields += [str(int(f)) for f in result["over"]]
            fields += [str(int(f)) for f in result["under"]]
            fields += [str(int(result["ran"]))]
            fields += [hexw(e, 17) for e in result["err"]]
            out.write("T " + " ".join(fields) + "\n")
            count += 1
        out.write("E %d\n" % count)
    return events


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--ticks", type=int, default=20000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    events = generate(args.seed, args.ticks, args.out)
    missed = []
    for name, need in sorted(REQUIRED.items()):
        got = events.counts.get(name, 0)
        print("law_gen: %-16s %d" % (name, got))
        if got < need:
            missed.append("%s (%d of %d)" % (name, got, need))
    if missed:
        print("law_gen: FAIL, corner cases not reached: " + ", ".join(missed))
        return 1
    print("law_gen: %d ticks written to %s" % (args.ticks, args.out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
