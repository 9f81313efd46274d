# ==============================================================================
# llrcheck.py : LLR memory request count over the window schedule
# ==============================================================================

import numpy as np

from . import code

LLR_LANES = 6
LLR_BANKS = 16


# ------------------------------------------------------------------------------
# Request lists
# ------------------------------------------------------------------------------
def _schedule(wins):
    """(slot n, sub-slot j, forward step, backward step) per sub-slot, -1 for none."""
    for n in range(wins + 1):
        for j in range(code.WIN_LEN):
            fwd = code.WIN_LEN * n + j if n < wins else -1
            bwd = code.WIN_LEN * (n - 1) + code.WIN_LEN - 1 - j if n >= 1 else -1
            yield n, j, fwd, bwd


def outer_requests(rate_code):
    """Read and write requests of an outer phase as (cycle, address) arrays."""
    steps = code.outer_seg_steps(rate_code)
    wins = code.outer_windows(rate_code)
    step_idx, _ = code.puncture_map(rate_code)
    pi = code.pi_table()
    bits_of_step = [[] for _ in range(code.steps_of(rate_code))]
    for x, t in enumerate(step_idx):
        bits_of_step[t].append(x)

    reads = []
    writes = []
    for n, j, fwd, bwd in _schedule(wins):
        cycle = code.WIN_LEN * n + j
        for engine in range(code.ENGINES):
            if 0 <= fwd < steps:
                reads += [(cycle, pi[x]) for x in bits_of_step[engine * steps + fwd]]
            if 0 <= bwd < steps:
                writes += [(cycle, pi[x]) for x in bits_of_step[engine * steps + bwd]]
    return np.array(reads), np.array(writes)


def inner_requests(m_code):
    """Read and write requests of an inner phase as (cycle, address) arrays."""
    m = code.bits_per_symbol(m_code)
    q = code.cycles_per_step_inner(m_code)
    firsts, sizes = code.inner_seg(m_code)
    wins = code.inner_windows(m_code)
    groups = [list(range(0, min(4, m))), list(range(4, m))]

    reads = []
    writes = []
    for n, j, fwd, bwd in _schedule(wins):
        base = (code.WIN_LEN * n + j) * q
        for engine in range(code.ENGINES):
            for local, requests in ((fwd, reads), (bwd, writes)):
                if not 0 <= local < sizes[engine]:
                    continue
                symbol = firsts[engine] + local
                for offset, bits in enumerate(groups):
                    requests += [(base + offset, m * symbol + k) for k in bits]
    return np.array(reads), np.array(writes)


# ------------------------------------------------------------------------------
# Checks
# ------------------------------------------------------------------------------
def lane_load(requests):
    """Largest number of requests on one (bank, lane) in one cycle."""
    cycle = requests[:, 0].astype(np.int64)
    addr = requests[:, 1].astype(np.int64)
    bank = addr // code.SEG_BITS
    lane = addr % LLR_LANES
    key = (cycle * LLR_BANKS + bank) * LLR_LANES + lane
    return int(np.bincount(key).max())


def check_phase(reads, writes):
    """Problems found in one phase's requests, as a list of strings."""
    problems = []
    if lane_load(reads) > 1:
        problems.append("a (bank, lane) takes %d reads in one cycle" % lane_load(reads))
    if lane_load(writes) > 1:
        problems.append("a (bank, lane) takes %d writes in one cycle" % lane_load(writes))
    read_count = np.bincount(reads[:, 1], minlength=code.CW_BITS)
    write_count = np.bincount(writes[:, 1], minlength=code.CW_BITS)
    if len(read_count) != code.CW_BITS or np.any(read_count != 1):
        problems.append("%d addresses not read exactly once" % np.sum(read_count != 1))
    if len(write_count) != code.CW_BITS or np.any(write_count != 1):
        problems.append("%d addresses not written exactly once" % np.sum(write_count != 1))
    if not problems:
        read_cycle = np.empty(code.CW_BITS, dtype=np.int64)
        write_cycle = np.empty(code.CW_BITS, dtype=np.int64)
        read_cycle[reads[:, 1]] = reads[:, 0]
        write_cycle[writes[:, 1]] = writes[:, 0]
        if np.any(write_cycle <= read_cycle):
            problems.append("an address is written before it is read")
    return problems


def check_all():
    """Problems of every outer rate and inner order, keyed by phase name."""
    result = {}
    for rate_code in range(3):
        result["outer rate %s" % code.RATE_NAMES[rate_code]] = check_phase(*outer_requests(rate_code))
    for m_code in range(4):
        result["inner M=%d" % code.m_of(m_code)] = check_phase(*inner_requests(m_code))
    return result
