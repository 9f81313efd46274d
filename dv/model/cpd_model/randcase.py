# =============================================================================
# randcase.py : constrained-random top-level cases from a seed
# =============================================================================

import argparse
import json
import math
import os
import random
import sys

from . import code
from . import regs
from . import top

# -----------------------------------------------------------------------------
# Limits
# -----------------------------------------------------------------------------
# Cycles on air of one case, gaps included, which bounds its run time
AIR_BUDGET   = 110000
BURSTS       = (2, 5)
MODE_WEIGHTS = (5, 3, 2, 1)
LEAD_CYCLES  = 400
SYNC_CYCLES  = (code.PREAMBLE_SYMS + code.SYNC_SYMS) * code.FRAME_SLOTS // 8
FRAME_CYCLES = top.FRAME_CYCLES

# The flow model in buffers.py times the decoder and the output only
# roughly. A draw whose drop or soft-reset outcome lies closer than these
# margins to that timing is thrown away and drawn again.
DROP_MARGIN  = 1500
SRST_MARGIN  = 800
ATTEMPTS     = 8

# Second and third draws. Their items are drawn from streams of their own
# after the draw before is complete, so that a seed's earlier cases never
# change.
DRAWS        = (1, 2, 3)
LONG_COUNT   = (9, 128)
SHORT_GAP    = (1, 255)
ARM_LEAD     = 100
ARM_CLEAR    = 800

# Third draw
LONG_AIR     = 150000
LONG_BURST   = (5, 8)
ITER_FIELDS  = (0, 9, 10, 11, 12, 13, 14, 15)
ENABLE_CLEAR = 600
RESET_APART  = 25000
HARD_AFTER   = (-0.5, 6000)


def cw_cycles(m_code):
    return code.symbols_per_cw(m_code) * code.m_of(m_code) * 5 // 32


# -----------------------------------------------------------------------------
# Bursts
# -----------------------------------------------------------------------------
def draw_bursts(rng, top_code):
    count = rng.randint(*BURSTS)
    reserve = SYNC_CYCLES + FRAME_CYCLES + cw_cycles(0)
    budget = AIR_BUDGET - LEAD_CYCLES
    bursts = []
    for index in range(count):
        last = index == count - 1
        left = budget - reserve * (count - index - 1)
        spec = {}
        if index > 0:
            roll = rng.random()
            if roll < 0.4:
                spec["gap_slots"] = 0
            elif roll < 0.8:
                spec["gap_slots"] = rng.randint(256, 4000)
            else:
                spec["gap_slots"] = rng.randint(4000, 40000)
            spec["gap_slots"] = min(spec["gap_slots"], 8 * (left - reserve))
        gap = spec.get("gap_slots", 0) // 8
        room = left - gap - SYNC_CYCLES - FRAME_CYCLES

        modes = [m for m in range(top_code + 1) if cw_cycles(m) <= room]
        m_code = rng.choices(modes, weights=[MODE_WEIGHTS[m] for m in modes])[0]
        rate_code = rng.randrange(3)
        most = max(1, min(4, room // cw_cycles(m_code)))
        # The last burst is always whole and in order. A cut last burst ends
        # on loss of signal after the event file has ended, where the model
        # stops.
        roll = rng.random()
        kind = "normal"
        if not last and roll < 0.12:
            kind = "header_error"
        elif not last and roll < 0.27:
            kind = "truncated"

        spec.update(m_code=m_code, rate_code=rate_code, codewords=rng.randint(1, most))
        sent = spec["codewords"]
        if kind == "header_error":
            sent = 0
            spec["codewords"] = rng.randint(1, 8)
            spec["sent"] = 0
            roll = rng.random()
            if roll < 0.6:
                spec["header_flip"] = sorted(rng.sample(range(code.HEADER_BITS), 2))
            elif roll < 0.8 or top_code == 3:
                spec["rate_code"] = 3
            else:
                spec["m_code"] = 3
        elif kind == "truncated":
            spec["codewords"] = rng.randint(1, 8)
            whole = rng.randint(0, min(spec["codewords"], most) - 1)
            cut = 0.0 if rng.random() < 0.2 else round(rng.uniform(0.1, 0.9), 2)
            if whole == 0 and cut == 0.0:
                cut = 0.5
            sent = round(whole + cut, 2)
            spec["sent"] = sent
        elif rng.random() < 0.15:
            spec["header_flip"] = [rng.randrange(code.HEADER_BITS)]
        if kind != "header_error" and rng.random() < 0.1:
            # forced mode over a header that is in error
            spec["forced_mode"] = [m_code, rate_code, spec["codewords"]]
            spec["header_flip"] = sorted(rng.sample(range(code.HEADER_BITS), 2))

        used = gap + SYNC_CYCLES + FRAME_CYCLES + math.ceil(sent) * cw_cycles(m_code)
        budget -= used
        spec["kind"] = kind
        bursts.append(spec)
    return bursts


def timeline(bursts):
    """Approximate first payload cycle of every burst, and the end of the air."""
    now = LEAD_CYCLES
    firsts = []
    for spec in bursts:
        now += spec.get("gap_slots", 0) // 8 + SYNC_CYCLES + FRAME_CYCLES
        firsts.append(now)
        sent = spec["codewords"] if spec.get("sent", -1) < 0 else spec["sent"]
        now += int(sent * cw_cycles(spec["m_code"]))
    return firsts, now


def complete_codewords(bursts):
    """(burst, codeword) of every codeword that arrives whole."""
    out = []
    for index, spec in enumerate(bursts):
        if spec["kind"] == "header_error":
            continue
        sent = spec["codewords"] if spec.get("sent", -1) < 0 else int(spec["sent"])
        out += [(index, number) for number in range(sent)]
    return out


# -----------------------------------------------------------------------------
# Host actions
# -----------------------------------------------------------------------------
def soft_reset(rng, bursts, firsts):
    """A soft reset a random time after a codeword's last slot, or None."""
    whole = complete_codewords(bursts)
    choices = list(whole)
    rng.shuffle(choices)
    for burst, number in choices:
        spec = bursts[burst]
        high = 3000
        sent = spec["codewords"] if spec.get("sent", -1) < 0 else spec["sent"]
        if (burst, number + 1) not in whole and burst + 1 < len(bursts):
            # The reset drops the pending start, so the next burst must be
            # armed again well before its start.
            tail = (sent - number - 1) * cw_cycles(spec["m_code"])
            follow = bursts[burst + 1].get("gap_slots", 0) // 8 + SYNC_CYCLES
            high = min(high, int(tail) + follow - 700)
        if high < 40:
            continue
        offset = rng.randint(40, high)
        return {"op": "soft_reset", "after_cw": [burst, number, offset], "hold_previous": True}
    return None


def register_read(rng, build, case, burst):
    """One read whose value the register map fixes in the middle of a payload."""
    en_acq, max_m = top.BUILDS[build]
    ctrl = top.CTRL_ENABLE | top.CTRL_FT_EN | (case.get("iter_max", 8) << 8)
    if case.get("early_stop"):
        ctrl |= top.CTRL_ES_EN
    reads = [
        (regs.STATUS, 4, regs.STATUS_STATE | regs.STATUS_SRST_ACTIVE, 0),
        (regs.BURST_NUM, burst, 0xFFFF, 0),
        (regs.ID, regs.ID_VALUE, 0xFFFFFFFF, 0),
        (regs.VERSION, regs.version(en_acq, max_m), 0xFFFFFFFF, 0),
        (regs.CTRL, ctrl, 0xFFFFFFFF & ~top.CTRL_FM_EN, 0),
        (regs.ERROR, 0, 0x3, 0),
        (regs.LOOP_GAIN, 0x00000B09, 0xFFFFFFFF, 0),
        (regs.LOCK_THR, 0x00000200, 0xFFFFFFFF, 0),
        (regs.LOS, 0x00000218, 0xFFFFFFFF, 0),
        (regs.ACQ_DETECT, 0x00100020, 0xFFFFFFFF, 0),
        (regs.ACQ_SYNC, 0x01900E7C, 0xFFFFFFFF, 0),
        (rng.choice(regs.RESERVED), 0, 0xFFFFFFFF, 0),
        (rng.choice(regs.UNMAPPED), 0, 0xFFFFFFFF, regs.SLVERR),
    ]
    addr, value, mask, resp = reads[0] if rng.random() < 0.3 else rng.choice(reads)
    return {"op": "read", "addr": addr, "value": value, "mask": mask, "resp": resp}


def draw_actions(rng, build, case, bursts, firsts, end):
    actions = []
    # Every action keeps clear of the arm writes and of other actions, so
    # that its command is never reached after its cycle.
    busy = [60] + [first - FRAME_CYCLES + 400 for first in firsts[:-1]]

    def free(cycle, distance=2000):
        return all(abs(cycle - other) > distance for other in busy)

    def place(burst, number, fraction):
        spec = bursts[burst]
        offset = -int(fraction * cw_cycles(spec["m_code"]))
        return firsts[burst] + (number + 1) * cw_cycles(spec["m_code"]) + offset, offset

    reset = soft_reset(rng, bursts, firsts) if rng.random() < 0.25 else None
    reset_burst = None
    if reset is not None:
        actions.append(reset)
        burst, number, offset = reset["after_cw"]
        reset_burst = burst
        busy.append(firsts[burst] + (number + 1) * cw_cycles(bursts[burst]["m_code"]) + offset)
        case["early_stop"] = False

    quiet = [(b, n) for b, n in complete_codewords(bursts) if b != reset_burst]
    if reset is None and quiet and rng.random() < 0.2:
        burst, number = rng.choice(quiet)
        cycle, offset = place(burst, number, 0.75)
        actions.append({"op": "counter_clear", "after_cw": [burst, number, offset]})
        busy.append(cycle)
    for _ in range(rng.choice((0, 0, 1, 2, 3))):
        if not quiet:
            break
        burst, number = rng.choice(quiet)
        cycle, offset = place(burst, number, 0.5)
        if free(cycle):
            read = register_read(rng, build, case, burst)
            read["after_cw"] = [burst, number, offset]
            actions.append(read)
            busy.append(cycle)

    # output backpressure
    if reset is None:
        for _ in range(rng.choice((0, 0, 0, 1, 2, 3))):
            start = rng.randint(100, end)
            length = rng.choice((rng.randint(1, 64), rng.randint(100, 3000),
                                 rng.randint(10000, 70000)))
            if free(start, 100) and free(start + length, 100):
                case.setdefault("holds", []).append({"from": start, "to": start + length})
                busy += [start, start + length]
        for _ in range(rng.choice((0, 0, 0, 1, 2))):
            cycle = rng.randint(100, end)
            if free(cycle, 100):
                actions.append({"op": "ready", "cycle": cycle,
                                "permille": rng.choice((1000, rng.randint(50, 950)))})
                busy.append(cycle)
    if actions:
        case["actions"] = actions
    return busy


# -----------------------------------------------------------------------------
# Second draw
# -----------------------------------------------------------------------------
def widen(rng, case, bursts, busy):
    """Items of the second draw, applied to a finished first-draw case."""
    ops = {a["op"] for a in case.get("actions", [])}

    for index, spec in enumerate(bursts):
        if rng.random() < 0.1:
            spec["data"] = "zero"
        if spec["kind"] == "truncated" and rng.random() < 0.4:
            spec["codewords"] = rng.randint(*LONG_COUNT)
        if index > 0 and spec.get("gap_slots") == 0 and rng.random() < 0.25:
            spec["gap_slots"] = rng.randint(*SHORT_GAP)

    if rng.random() < 0.3:
        case["link"]["drift_ppm_s"] = round(rng.uniform(-1.0, 1.0), 2)

    # loop shifts, lock threshold and loss of signal
    if rng.random() < 0.3:
        case["loop"] = {"kp": rng.randint(7, 11), "ki": rng.randint(9, 13),
                        "lock_thr": rng.randint(0x40, 0x2000),
                        "los_level": rng.randint(1, 3),
                        "los_syms": rng.choice((0, rng.randint(8, 48)))}

    # Late arm writes, in the payload of the burst before or in the gap. The
    # soft reset moves arm writes of its own, so it takes none.
    if "soft_reset" in ops:
        return
    firsts, _ = timeline(bursts)
    starts = [first - FRAME_CYCLES for first in firsts]
    for index in range(1, len(bursts)):
        if rng.random() >= 0.25:
            continue
        most = starts[index] - starts[index - 1] - ARM_CLEAR
        if most <= ARM_LEAD:
            continue
        lead = rng.randint(ARM_LEAD, most)
        cycle = starts[index] - lead
        if all(abs(cycle - other) > 150 for other in busy):
            bursts[index]["arm_lead"] = lead
            busy.append(cycle)


def loop_reads(case):
    """Reads of the loop registers expect the values that the case writes."""
    if "loop" not in case:
        return
    loop = case["loop"]
    values = {regs.LOOP_GAIN: loop["kp"] | (loop["ki"] << 8),
              regs.LOCK_THR: loop["lock_thr"],
              regs.LOS: loop["los_syms"] | (loop["los_level"] << 8)}
    for action in case.get("actions", []):
        if action["op"] == "read" and action["addr"] in values:
            action["value"] = values[action["addr"]]


# -----------------------------------------------------------------------------
# Third draw
# -----------------------------------------------------------------------------
def referenced(case):
    """Bursts that an action or a dense run is placed against."""
    items = case.get("actions", []) + case.get("dense_cycles", [])
    return {item[key][0] for item in items for key in ("after_cw", "from_cw") if key in item}


def lengthen(rng, bursts):
    """One normal burst at M=16 or 32 carries 5 to 8 codewords."""
    firsts, end = timeline(bursts)
    candidates = [i for i, spec in enumerate(bursts)
                  if spec["kind"] == "normal" and spec["m_code"] <= 1]
    if not candidates:
        return
    spec = bursts[rng.choice(candidates)]
    room = (LONG_AIR - end) // cw_cycles(spec["m_code"]) + spec["codewords"]
    if room < LONG_BURST[0]:
        return
    spec["codewords"] = rng.randint(LONG_BURST[0], min(LONG_BURST[1], room))
    if spec.get("forced_mode"):
        spec["forced_mode"][2] = spec["codewords"]


def triple_error(rng, case, bursts):
    """A header with three flipped bits on a burst that has a burst after it.

    Extended Hamming decoding takes three errors for one at another
    position, so the header decodes to a different mode or to one in error.
    The receive model decides which from the header it sums.
    """
    taken = referenced(case)
    candidates = [i for i, spec in enumerate(bursts[:-1])
                  if spec["kind"] == "normal" and i not in taken and not spec.get("forced_mode")]
    if not candidates:
        return
    spec = bursts[rng.choice(candidates)]
    spec["header_flip"] = sorted(rng.sample(range(code.HEADER_BITS), 3))
    case.pop("latency_bounds", None)


def refused_mode(rng, build, bursts):
    """An FM_MODE write that is refused, so the burst runs in the old value.

    A write of M=128 is refused by the MAX_M = 64 build and one of rate code
    3 by every build. The burst is sent in the mode the register holds, which
    is written just before where it differs from the value left by earlier
    bursts.
    """
    _, max_m = top.BUILDS[build]
    held = (0, 2, 1)
    candidates = []
    for index, spec in enumerate(bursts):
        if spec["kind"] == "normal":
            candidates.append((index, held))
        forced = spec.get("forced_mode")
        if forced and forced[1] != 3 and code.m_of(forced[0]) <= max_m:
            held = tuple(forced)
    candidates = [(i, h) for i, h in candidates if len(bursts[i].get("header_flip", [])) != 3]
    if not candidates:
        return
    index, held = rng.choice(candidates)
    spec = bursts[index]
    mode = (spec["m_code"], spec["rate_code"], spec["codewords"])
    # The last burst may follow a hard reset, which sets FM_MODE back
    if index == len(bursts) - 1:
        held = None
    if max_m == 64 and rng.random() < 0.8:
        request = [3, rng.randrange(4), rng.randint(1, 128)]
    else:
        request = [rng.randrange(4 if max_m == 128 else 3), 3, rng.randint(1, 128)]
    spec["forced_mode"] = [request] if mode == held else [list(mode), request]
    if rng.random() < 0.5:
        spec["header_flip"] = sorted(rng.sample(range(code.HEADER_BITS), 2))


def clear_output_items(case):
    """Take out the items that a soft reset does not go with."""
    case.pop("holds", None)
    case.pop("latency_bounds", None)
    case["early_stop"] = False
    actions = [a for a in case.get("actions", []) if a["op"] not in ("ready", "counter_clear")]
    if len(actions) != len(case.get("actions", [])):
        case["counters"] = True
    case["actions"] = actions


def cw_cycle(bursts, firsts, where):
    """Approximate cycle of an after_cw placement."""
    burst, number, offset = where
    return firsts[burst] + (number + 1) * cw_cycles(bursts[burst]["m_code"]) + offset


def soft_resets(rng, case, bursts, busy):
    """Two soft resets, each placed as the first draw places one.

    The second lies in a later burst and at least RESET_APART cycles after
    the first, so that the decoder has finished with the codewords the
    first discarded. The model checks that as well.
    """
    firsts, _ = timeline(bursts)
    actions = case.get("actions", [])
    old = [a for a in actions if a["op"] == "soft_reset"]
    placed = [cw_cycle(bursts, firsts, a["after_cw"]) for a in actions if "after_cw" in a]
    resets = list(old)
    added = []
    for _ in range(ATTEMPTS):
        if len(resets) >= 2:
            break
        reset = soft_reset(rng, bursts, firsts)
        if reset is None:
            break
        burst = reset["after_cw"][0]
        cycle = cw_cycle(bursts, firsts, reset["after_cw"])
        if len(bursts[burst].get("header_flip", [])) == 3:
            continue
        if any(burst == other["after_cw"][0] or
               abs(cycle - cw_cycle(bursts, firsts, other["after_cw"])) < RESET_APART
               for other in resets):
            continue
        if all(abs(cycle - other) > 2000 for other in placed):
            resets.append(reset)
            added.append(reset)
            placed.append(cycle)
    if len(resets) < 2:
        return
    if not old:
        clear_output_items(case)
    case.setdefault("actions", []).extend(added)
    busy += [cw_cycle(bursts, firsts, a["after_cw"]) for a in added]
    for spec in bursts:
        spec.pop("arm_lead", None)


def hard_reset(rng, case, bursts, busy):
    """An i_rst_n while the burst before the last is decoded or received.

    The last burst follows in the epoch after the reset. Items placed in
    absolute cycles after the reset are taken out, and those placed against
    the last burst move with it.
    """
    if len(bursts) < 2:
        return False
    firsts, _ = timeline(bursts)
    last = len(bursts) - 1
    actions = case.get("actions", [])
    if any(a["op"] == "soft_reset" and a["after_cw"][0] == last for a in actions):
        return False
    whole = [n for b, n in complete_codewords(bursts) if b == last - 1]
    if not whole:
        return False
    number = rng.choice(whole)
    per = cw_cycles(bursts[last - 1]["m_code"])
    offset = rng.randint(int(HARD_AFTER[0] * per), HARD_AFTER[1])
    cycle = firsts[last - 1] + (number + 1) * per + offset
    if any(a["op"] == "soft_reset" and abs(cycle - cw_cycle(bursts, firsts, a["after_cw"])) < 3000
           for a in actions):
        return False

    kept = []
    for action in actions:
        if "after_cw" in action and action["after_cw"][0] == last:
            action["epoch"] = 1
            action["after_cw"][0] = 0
            # burst numbers start again from 0
            if action["op"] == "read" and action["addr"] == regs.BURST_NUM:
                action["value"] = 0
        elif "after_cw" in action and cw_cycle(bursts, firsts, action["after_cw"]) > cycle - 500:
            continue
        elif action.get("cycle", 0) > cycle - 500:
            continue
        kept.append(action)
    kept.append({"op": "hard_reset", "after_cw": [last - 1, number, offset]})
    case["actions"] = kept
    case["holds"] = [h for h in case.get("holds", []) if h["to"] < cycle - 500]
    if not case["holds"]:
        del case["holds"]
    busy.append(cycle)
    for item in case.get("dense_cycles", []):
        if item["from_cw"][0] == last:
            item["epoch"] = 1
            item["from_cw"][0] = 0
    spec = bursts[last]
    spec["epoch"] = 1
    spec.pop("arm_lead", None)
    spec["gap_slots"] = min(spec.get("gap_slots", 0), 2000)
    return True


def enable_toggles(rng, case, bursts, busy):
    """CTRL.ENABLE cleared and set again in the gap before a burst."""
    firsts, _ = timeline(bursts)
    actions = case.setdefault("actions", [])
    for index in range(1, len(bursts)):
        if bursts[index].get("epoch", 0) or rng.random() >= 0.4:
            continue
        before = bursts[index - 1]
        sent = before["codewords"] if before.get("sent", -1) < 0 else before["sent"]
        if before["kind"] == "header_error":
            sent = 0
        low = firsts[index - 1] + int(math.ceil(sent) * cw_cycles(before["m_code"])) + 100
        start = firsts[index] - FRAME_CYCLES
        high = start - ENABLE_CLEAR
        if high - low < 100:
            continue
        clear = rng.randint(low, high - 50)
        again = rng.randint(clear + 20, high)
        if all(abs(c - other) > 600 for c in (clear, again) for other in busy):
            actions += [{"op": "enable", "cycle": clear, "value": 0},
                        {"op": "enable", "cycle": again, "value": 1}]
            busy += [clear, again]


def iter_field(rng, case):
    """ITER_MAX written as 0 or 9 to 15, which CTRL stores as 1 or 8."""
    resets = any(a["op"] == "soft_reset" for a in case.get("actions", []))
    field = rng.choice(ITER_FIELDS[1:] if resets else ITER_FIELDS)
    case["iter_max"] = field
    case.setdefault("actions", []).append(
        {"op": "read", "cycle": 300, "addr": regs.CTRL, "value": 0,
         "mask": 0xFFFFFFFF & ~top.CTRL_FM_EN, "resp": 0})


def ctrl_read(case, stored):
    value = top.CTRL_ENABLE | top.CTRL_FT_EN | (stored << 8)
    if case.get("early_stop"):
        value |= top.CTRL_ES_EN
    return value


def extend(rng, build, case, bursts, busy):
    """Items of the third draw, applied to a finished second-draw case."""
    if rng.random() < 0.35:
        lengthen(rng, bursts)
    if rng.random() < 0.35:
        triple_error(rng, case, bursts)
    _, max_m = top.BUILDS[build]
    if rng.random() < (0.6 if max_m == 64 else 0.2):
        refused_mode(rng, build, bursts)

    had_reset = any(a["op"] == "soft_reset" for a in case.get("actions", []))
    if had_reset or rng.random() < 0.3:
        soft_resets(rng, case, bursts, busy)
    if rng.random() < 0.35:
        hard_reset(rng, case, bursts, busy)
    if rng.random() < 0.5:
        enable_toggles(rng, case, bursts, busy)
    if rng.random() < 0.35:
        iter_field(rng, case)

    # CTRL reads of the first draw follow the settings above
    stored = min(max(case.get("iter_max", 8), 1), 8)
    for action in case.get("actions", []):
        if action["op"] == "read" and action["addr"] == regs.CTRL:
            action["value"] = ctrl_read(case, stored)
    if not case.get("actions"):
        case.pop("actions", None)


# -----------------------------------------------------------------------------
# Case
# -----------------------------------------------------------------------------
def case_name(seed, draw_version):
    return f"rand-{seed}" if draw_version == 1 else f"rand{draw_version}-{seed}"


def draw(seed, build="default", attempt=0, draw_version=1):
    rng = random.Random(f"rand-{seed}/{build}/{attempt}")
    en_acq, max_m = top.BUILDS[build]
    top_code = 3 if max_m == 128 else 2
    base = case_name(seed, draw_version)
    name = base if attempt == 0 else f"{base}-{attempt}"
    case = {"seed": name, "build": build}

    nb = 0.0 if rng.random() < 0.1 else round(rng.uniform(0.01, 0.15), 3)
    case["link"] = {"ns": round(rng.uniform(2.5, 8.0), 2), "nb": nb,
                    "ppm": round(rng.uniform(-50.0, 50.0), 1), "pulse_width": 0.6}
    case["slot_phase"] = round(rng.uniform(0.05, 0.95), 2)
    if rng.random() < 0.3:
        case["rate_error_ppm"] = round(rng.uniform(-5.0, 5.0), 1)
    if rng.random() < 0.2:
        case["bad_window_fraction"] = round(rng.uniform(0.0005, 0.005), 4)
    case["early_stop"] = rng.random() < 0.5
    if rng.random() < 0.2:
        case["iter_max"] = rng.randint(1, 7)
    if rng.random() < 0.5:
        case["ready_permille"] = rng.randint(150, 950)
        case["tb_seed"] = rng.randint(1, 1 << 30)

    bursts = draw_bursts(rng, top_code)
    firsts, end = timeline(bursts)
    busy = draw_actions(rng, build, case, bursts, firsts, end)

    whole = complete_codewords(bursts)
    if whole and rng.random() < 0.1:
        burst, number = rng.choice(whole)
        case["dense_cycles"] = [{"from_cw": [burst, number, -rng.randint(500, 5000)],
                                 "length": rng.randint(50, 400)}]

    ops = {a["op"] for a in case.get("actions", [])}
    if "counter_clear" not in ops:
        case["counters"] = True
    steady = all(b["m_code"] == 0 or b["kind"] == "header_error" for b in bursts)
    if steady and "ready_permille" not in case and not case.get("holds") and not ops & {
            "soft_reset", "ready"}:
        case["latency_bounds"] = True

    # A hold over most of the case fills every buffer, so that codewords are
    # dropped. It is drawn last, so the rest of a seed's case is the same
    # with or without it.
    if "soft_reset" not in ops and rng.random() < 0.15:
        start = rng.randint(100, end // 3)
        stop = min(start + rng.randint(end // 2, end), end + 5000)
        if all(abs(cycle - other) > 100 for cycle in (start, stop) for other in busy):
            case.setdefault("holds", []).append({"from": start, "to": stop})
            case.pop("latency_bounds", None)
            busy += [start, stop]

    if draw_version >= 2:
        widen(random.Random(f"rand-{seed}/{build}/{attempt}/draw2"), case, bursts, busy)
    if draw_version >= 3:
        extend(random.Random(f"rand-{seed}/{build}/{attempt}/draw3"), build, case, bursts, busy)
    if draw_version >= 2:
        loop_reads(case)

    for spec in bursts:
        del spec["kind"]
    case["bursts"] = bursts
    return case


# -----------------------------------------------------------------------------
# Expansion
# -----------------------------------------------------------------------------
def expand(seed, build, out_dir, draw_version=1):
    """Draw the case of a seed and expand it with the model, drawing again
    while an outcome is too close to the flow model's timing."""
    for attempt in range(ATTEMPTS):
        case = draw(seed, build, attempt, draw_version)
        case["name"] = case_name(seed, draw_version)
        scenario = top.Scenario(json.loads(json.dumps(case)), out_dir)
        scenario.run()
        margin = min(scenario.drop_margin, scenario.srst_margin)
        if scenario.drop_margin >= DROP_MARGIN and scenario.srst_margin >= SRST_MARGIN:
            with open(os.path.join(out_dir, "case.json"), "w") as out:
                json.dump(case, out, indent=2)
                out.write("\n")
            print(f"randcase: seed {seed} attempt {attempt}, margin {margin} cycles")
            return 0
        print(f"randcase: seed {seed} attempt {attempt} is {margin} cycles from a timing"
              " the model does not hold, drawing again")
    print(f"randcase: seed {seed} gave no usable case in {ATTEMPTS} attempts")
    return 1


def main(argv=None):
    parser = argparse.ArgumentParser(description="Draw and expand a random top-level case.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--build", default="default", choices=sorted(top.BUILDS))
    parser.add_argument("--out", required=True)
    parser.add_argument("--draw", type=int, default=1, choices=DRAWS,
                        help="1 is the first draw, 2 and 3 add further items")
    parser.add_argument("--case-only", action="store_true",
                        help="print the drawn case without expanding it")
    args = parser.parse_args(argv)
    if args.case_only:
        print(json.dumps(draw(args.seed, args.build, 0, args.draw), indent=2))
        return 0
    os.makedirs(args.out, exist_ok=True)
    return expand(args.seed, args.build, args.out, args.draw)


if __name__ == "__main__":
    sys.exit(main())
