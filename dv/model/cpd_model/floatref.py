# ==============================================================================
# floatref.py : exact log-MAP floating-point SCPPM decoder
# ==============================================================================

import numpy as np

from . import code

ITERATIONS = 8


# ------------------------------------------------------------------------------
# Log-domain helpers
# ------------------------------------------------------------------------------
def lse(x, axis):
    """ln(sum(exp(x))) over the given axes, exact to float64 rounding."""
    peak = np.max(x, axis=axis, keepdims=True)
    peak = np.where(np.isfinite(peak), peak, 0.0)
    total = np.log(np.sum(np.exp(x - peak), axis=axis, keepdims=True)) + peak
    return np.squeeze(total, axis=axis)


def lse_subsets(x, masks):
    """lse of x (..., T) over each subset of its last axis, masks (T, S).

    One exponential pass serves every subset. Entries whose subset sum
    underflows are recomputed exactly, so large LLRs stay finite.
    """
    peak = np.max(x, axis=-1, keepdims=True)
    sums = np.exp(x - peak) @ masks.astype(np.float64)
    with np.errstate(divide="ignore"):
        out = np.log(sums) + peak
    low = sums < 1e-250
    if np.any(low):
        rows = np.nonzero(low)
        for subset in np.unique(rows[-1]):
            pick = rows[-1] == subset
            index = tuple(r[pick] for r in rows[:-1])
            values = np.where(masks[:, subset], x[index], -np.inf)
            out[index + (np.full(pick.sum(), subset),)] = lse(values, axis=-1)
    return out


# ------------------------------------------------------------------------------
# Inner code: accumulator and PPM
# ------------------------------------------------------------------------------
_inner_cache = {}


def inner_tables(m_code):
    """Input bits d[s, v, k] of every start state and symbol value."""
    if m_code not in _inner_cache:
        m = code.bits_per_symbol(m_code)
        values = np.arange(code.m_of(m_code))
        a = (values[:, None] >> np.arange(m - 1, -1, -1)) & 1
        d = np.zeros((2, len(values), m), dtype=np.uint8)
        for s in range(2):
            d[s, :, 0] = a[:, 0] ^ s
            d[s, :, 1:] = a[:, 1:] ^ a[:, :-1]
        _inner_cache[m_code] = d
    return _inner_cache[m_code]


def inner_siso(channel, prior, m_code):
    """Inner extrinsic LLRs of d.

    channel (B, N, M) is the channel log-likelihood of each slot holding the
    pulse, prior (B, 16800) the prior LLRs of d. LLRs are ln P(0) - ln P(1).
    """
    d = inner_tables(m_code)
    m = d.shape[2]
    batch, symbols, _ = channel.shape
    zero = (1 - d).astype(np.float64)

    # Branch metrics gamma(s, v)
    prior_sym = prior.reshape(batch, symbols, m)
    gamma = channel[:, :, None, :] + np.einsum("bnk,svk->bnsv", prior_sym, zero)
    parity = np.arange(d.shape[1]) & 1
    trans = lse_subsets(gamma, np.stack([parity == 0, parity == 1], axis=1))

    # Forward from state 0, backward uniform
    alpha = np.empty((batch, symbols + 1, 2))
    alpha[:, 0] = [0.0, -np.inf]
    for i in range(symbols):
        nxt = np.logaddexp(alpha[:, i, 0, None] + trans[:, i, 0], alpha[:, i, 1, None] + trans[:, i, 1])
        alpha[:, i + 1] = nxt - nxt.max(axis=1, keepdims=True)
    beta = np.empty((batch, symbols + 1, 2))
    beta[:, symbols] = 0.0
    for i in range(symbols - 1, -1, -1):
        prev = np.logaddexp(trans[:, i, :, 0] + beta[:, i + 1, 0, None],
                            trans[:, i, :, 1] + beta[:, i + 1, 1, None])
        beta[:, i] = prev - prev.max(axis=1, keepdims=True)

    # Extrinsic output
    mu = alpha[:, :symbols, :, None] + gamma + beta[:, 1:, None, :][..., parity]
    bits = d.reshape(-1, m) == 1
    masks = np.concatenate([~bits, bits], axis=1)
    sums = lse_subsets(mu.reshape(batch, symbols, -1), masks)
    extrinsic = sums[..., :m] - sums[..., m:] - prior_sym
    return extrinsic.reshape(batch, -1)


# ------------------------------------------------------------------------------
# Outer code: punctured 4-state convolutional code
# ------------------------------------------------------------------------------
STATES = 4
_NEXT = np.array([code.next_state(s, u) for s in range(STATES) for u in (0, 1)])
_FROM = np.repeat(np.arange(STATES), 2)
_INPUT = np.tile([0, 1], STATES)
_BITS = np.array([code.trans_bits(s, u) for s in range(STATES) for u in (0, 1)])


def outer_siso(llr_c, rate_code):
    """Outer extrinsic LLRs of c and hard decisions of the trellis input.

    llr_c (B, 16800) holds the LLRs of the coded bits c.
    """
    batch = llr_c.shape[0]
    steps = code.steps_of(rate_code)
    step_idx, bit_idx = code.puncture_map(rate_code)

    # Per-step LLRs, zero where punctured
    llr = np.zeros((batch, steps, 3))
    llr[:, step_idx, bit_idx] = llr_c
    gamma = llr @ (1 - _BITS.T).astype(np.float64)

    # Forward from state 0, backward to the terminated state 0
    alpha = np.empty((batch, steps + 1, STATES))
    alpha[:, 0] = [0.0, -np.inf, -np.inf, -np.inf]
    into = np.array([np.flatnonzero(_NEXT == state) for state in range(STATES)])
    for t in range(steps):
        cand = alpha[:, t, _FROM] + gamma[:, t]
        nxt = np.logaddexp(cand[:, into[:, 0]], cand[:, into[:, 1]])
        alpha[:, t + 1] = nxt - nxt.max(axis=1, keepdims=True)
    beta = np.empty((batch, steps + 1, STATES))
    beta[:, steps] = [0.0, -np.inf, -np.inf, -np.inf]
    for t in range(steps - 1, -1, -1):
        cand = gamma[:, t] + beta[:, t + 1, _NEXT]
        prev = np.logaddexp(cand[:, 0::2], cand[:, 1::2])
        beta[:, t] = prev - prev.max(axis=1, keepdims=True)

    mu = alpha[:, :steps, _FROM] + gamma + beta[:, 1:, _NEXT]

    # Extrinsics of the coded bits, decisions of the input
    ones = np.concatenate([_BITS == 1, (_INPUT == 1)[:, None]], axis=1)
    sums = lse_subsets(mu, np.concatenate([~ones, ones], axis=1))
    ext = sums[..., 0:3] - sums[..., 4:7] - llr
    app = sums[..., 3] - sums[..., 7]
    decisions = (app < 0).astype(np.uint8)
    return ext[:, step_idx, bit_idx], decisions


# ------------------------------------------------------------------------------
# Iterative decoder
# ------------------------------------------------------------------------------
def channel_llr(counts, ns, nb):
    """Exact Poisson slot metric k*ln(1 + ns/nb)."""
    return np.asarray(counts, dtype=np.float64) * np.log1p(ns / nb)


@np.errstate(divide="ignore")
def decode(counts, ns, nb, m_code, rate_code, iterations=ITERATIONS):
    """Decode a batch of codewords from unsaturated slot counts.

    counts (B, symbols, M) in codeword symbol order. Returns the user bits
    (B, K) and the CRC pass flags (B,) after the last iteration.
    """
    counts = np.asarray(counts)
    if counts.ndim == 2:
        counts = counts[None]
    channel = channel_llr(counts, ns, nb)
    batch = counts.shape[0]
    pi = code.pi_table()
    k_bits = code.k_of(rate_code)

    prior_d = np.zeros((batch, code.CW_BITS))
    decisions = None
    for _ in range(iterations):
        ext_d = inner_siso(channel, prior_d, m_code)
        ext_c, decisions = outer_siso(ext_d[:, pi], rate_code)
        prior_d = np.empty_like(ext_c)
        prior_d[:, pi] = ext_c
        if not np.all(np.isfinite(prior_d)):
            raise FloatingPointError("non-finite extrinsic")

    length = k_bits + 32
    block = decisions[:, :length] ^ code.prbs15(length)[None]
    crc_ok = code.crc32_bits_batch(block) == 0
    return block[:, :k_bits], crc_ok
