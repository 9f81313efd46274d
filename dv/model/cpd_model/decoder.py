# ==============================================================================
# decoder.py : iteration loop, CRC pass and early stopping
# ==============================================================================

import numpy as np

from . import code
from . import siso

MAX_ITER = 8


# ------------------------------------------------------------------------------
# CRC pass
# ------------------------------------------------------------------------------
def crc_pass(decisions, rate_code):
    """Descrambled block b[0..K+31] and the CRC pass flag of raw decisions."""
    length = code.k_of(rate_code) + 32
    block = np.asarray(decisions)[:, :length] ^ code.prbs15(length)[None]
    return block, code.crc32_bits_batch(block) == 0


# ------------------------------------------------------------------------------
# Decode
# ------------------------------------------------------------------------------
def decode(counts, metric, m_code, rate_code, iterations=MAX_ITER, early_stop=False,
           record=False, batch_size=64):
    """Decode a batch of codewords.

    counts (B, symbols, M) slot counts in codeword symbol order, metric
    (B, 16) or (16,) channel metric tables. Returns a dict with the delivered
    data (B, K), crc_ok, iterations, early (the decode ended by early
    stopping), the numbers of inner and outer phases run, and with record
    set the lists inner_out, outer_out, dec and crc, one entry per
    iteration, each over the whole batch (rows of codewords that had
    stopped are zero).
    """
    assert 1 <= iterations <= MAX_ITER
    counts = np.asarray(counts)
    if counts.ndim == 2:
        counts = counts[None]
    batch = counts.shape[0]
    metric = np.asarray(metric, dtype=np.int32)
    if metric.ndim == 1:
        metric = np.broadcast_to(metric, (batch, 16))

    parts = []
    for start in range(0, batch, batch_size):
        part = slice(start, min(batch, start + batch_size))
        parts.append(_decode_part(counts[part], metric[part], m_code, rate_code,
                                  iterations, early_stop, record))
    if len(parts) == 1:
        return parts[0]
    result = {}
    for key, value in parts[0].items():
        if isinstance(value, list):
            result[key] = [np.concatenate([p[key][i] for p in parts]) for i in range(len(value))]
        else:
            result[key] = np.concatenate([p[key] for p in parts])
    return result


def _decode_part(counts, metric, m_code, rate_code, iterations, early_stop, record):
    batch = counts.shape[0]
    k_bits = code.k_of(rate_code)

    data = np.zeros((batch, k_bits), dtype=np.uint8)
    crc_ok = np.zeros(batch, dtype=bool)
    delivered = np.zeros(batch, dtype=np.int64)
    early = np.zeros(batch, dtype=bool)
    inner_runs = np.zeros(batch, dtype=np.int64)
    outer_runs = np.zeros(batch, dtype=np.int64)
    rec = {"inner_out": [], "outer_out": [], "dec": [], "crc": []}

    active = np.arange(batch)
    memory = None
    inner_state = None
    outer_state = None
    pending = None

    for it in range(1, iterations + 1):
        # inner phase, with the CRC pass of the previous iteration
        memory, inner_state = siso.inner_phase(counts[active], metric[active], memory,
                                               m_code, inner_state)
        inner_runs[active] += 1
        if record:
            rec["inner_out"].append(_scatter(memory, active, batch, np.int32))

        if early_stop and pending is not None:
            block, passed = pending
            stop = passed
            rows = active[stop]
            data[rows] = block[stop, :k_bits]
            crc_ok[rows] = True
            delivered[rows] = it - 1
            early[rows] = True
            keep = ~stop
            active = active[keep]
            memory = memory[keep]
            inner_state = {k: v[keep] for k, v in inner_state.items()}
            outer_state = {k: v[keep] for k, v in outer_state.items()}
            if len(active) == 0:
                break

        # outer phase and decisions
        memory, decisions, outer_state = siso.outer_phase(memory, rate_code, outer_state)
        outer_runs[active] += 1
        decisions = decisions.copy()
        decisions[:, k_bits + 32:] = 0
        block, passed = crc_pass(decisions, rate_code)
        pending = (block, passed)
        if record:
            rec["outer_out"].append(_scatter(memory, active, batch, np.int32))
            rec["dec"].append(_scatter(decisions, active, batch, np.uint8))
            rec["crc"].append(_scatter(passed, active, batch, bool))

    # limit reached
    if len(active):
        block, passed = pending
        data[active] = block[:, :k_bits]
        crc_ok[active] = passed
        delivered[active] = iterations

    result = {"data": data, "crc_ok": crc_ok, "iterations": delivered, "early": early,
              "inner_phases": inner_runs, "outer_phases": outer_runs}
    if record:
        result.update(rec)
    return result


def _scatter(rows, active, batch, dtype):
    full = np.zeros((batch,) + rows.shape[1:], dtype=dtype)
    full[active] = rows
    return full


# ------------------------------------------------------------------------------
# Helpers
# ------------------------------------------------------------------------------
def pack_words(bits, words):
    """Bits as 64-bit words, bit n at word n div 64, position n mod 64."""
    bits = np.asarray(bits, dtype=np.uint64)
    padded = np.zeros(words * 64, dtype=np.uint64)
    padded[:min(len(bits), words * 64)] = bits[:words * 64]
    weights = np.uint64(1) << np.arange(64, dtype=np.uint64)
    return [int(x) for x in (padded.reshape(words, 64) * weights).sum(axis=1, dtype=np.uint64)]
