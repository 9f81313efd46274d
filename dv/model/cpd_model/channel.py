# ==============================================================================
# channel.py : Poisson slot counts, ideal metric table, count words
# ==============================================================================

import math

import numpy as np

from . import code

COUNT_MAX     = 15
METRIC_MAX    = 63
METRIC_SCALE  = 4
CB_WORDS      = 600
CB_WORD_SLOTS = 32


# ------------------------------------------------------------------------------
# Slot counts
# ------------------------------------------------------------------------------
def slot_counts(values, m_code, ns, nb, rng, guard=False):
    """Saturated Poisson counts of every slot of the given symbols.

    values has shape (..., symbols). The result has shape (..., symbols, M),
    or (..., symbols, 1.25*M) with the guard slots when guard is set.
    """
    values = np.asarray(values, dtype=np.int64)
    slots = code.m_of(m_code) * (5 if guard else 4) // 4
    mean = np.full(values.shape + (slots,), float(nb))
    np.put_along_axis(mean, values[..., None], float(nb) + float(ns), axis=-1)
    counts = rng.poisson(mean)
    return np.minimum(counts, COUNT_MAX).astype(np.uint8)


# ------------------------------------------------------------------------------
# Metric table
# ------------------------------------------------------------------------------
def ideal_metric(ns, nb):
    """T[k] = min(63, round(4*k*ln(1 + ns/nb))) for k = 0..15.

    Halves round up. With nb = 0 every nonzero count takes the ceiling.
    """
    table = np.zeros(16, dtype=np.int64)
    for k in range(1, 16):
        if nb <= 0:
            table[k] = METRIC_MAX
        else:
            value = METRIC_SCALE * k * math.log1p(ns / nb)
            table[k] = min(METRIC_MAX, int(math.floor(value + 0.5)))
    return table


# ------------------------------------------------------------------------------
# Count words
# ------------------------------------------------------------------------------
def pack_count_slots(counts, m_code):
    """Counts of one codeword as (16 banks, 600 words, 32 slots).

    counts has shape (symbols, M) in codeword symbol order. A segment starts
    at word 0 of its engine's bank and unused words are zero.
    """
    counts = np.asarray(counts, dtype=np.uint8)
    m = code.m_of(m_code)
    firsts, sizes = code.inner_seg(m_code)
    words = np.zeros((code.ENGINES, CB_WORDS, CB_WORD_SLOTS), dtype=np.uint8)
    for engine in range(code.ENGINES):
        seg = counts[firsts[engine]:firsts[engine] + sizes[engine]]
        flat = seg.reshape(-1)
        if m == 16 and len(seg) % 2:
            flat = np.concatenate([flat, np.zeros(16, dtype=np.uint8)])
        used = len(flat) // CB_WORD_SLOTS
        words[engine, :used] = flat.reshape(used, CB_WORD_SLOTS)
    return words


def count_word_hex(word_slots):
    """32 hex digits of one count word, slot 31 first."""
    return "".join("%x" % value for value in word_slots[::-1])


def count_hex_lines(counts, m_code):
    """16 x 600 hex lines of a codeword's count words, bank by bank."""
    words = pack_count_slots(counts, m_code)
    return [count_word_hex(words[bank, w])
            for bank in range(code.ENGINES) for w in range(CB_WORDS)]


def unpack_count_slots(words, m_code):
    """Inverse of pack_count_slots, giving (symbols, M)."""
    m = code.m_of(m_code)
    firsts, sizes = code.inner_seg(m_code)
    counts = np.zeros((code.symbols_per_cw(m_code), m), dtype=np.uint8)
    for engine in range(code.ENGINES):
        flat = np.asarray(words[engine]).reshape(-1)[:sizes[engine] * m]
        counts[firsts[engine]:firsts[engine] + sizes[engine]] = flat.reshape(-1, m)
    return counts
