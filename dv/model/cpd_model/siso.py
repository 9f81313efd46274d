# ==============================================================================
# siso.py : bit-true inner and outer SISO phases
# ==============================================================================

import numpy as np

from . import code

# ------------------------------------------------------------------------------
# Arithmetic
# ------------------------------------------------------------------------------
CORR        = np.array([3, 2, 2, 2, 1, 1, 1, 1, 0], dtype=np.int32)
LLR_MAX     = 31
SM_MIN      = -512
SM_MAX      = 511
KNOWN_OTHER = -128


def maxstar(a, b):
    """max(a, b) plus the correction for min(|a - b|, 8)."""
    diff = np.minimum(np.abs(a - b), 8)
    return np.maximum(a, b) + CORR[diff]


def tree(x):
    """max* tree over the last axis, whose length is a power of two."""
    while x.shape[-1] > 1:
        x = maxstar(x[..., 0::2], x[..., 1::2])
    return x[..., 0]


def accumulate(x):
    """max* accumulation over the last axis in order."""
    acc = x[..., 0]
    for c in range(1, x.shape[-1]):
        acc = maxstar(acc, x[..., c])
    return acc


def sat6(x):
    """Clamp to the LLR range."""
    return np.clip(x, -LLR_MAX, LLR_MAX)


def normalize(x):
    """Metrics relative to state 0, saturated to the state metric range."""
    return np.clip(x - x[..., :1], SM_MIN, SM_MAX)


def known_state(shape, states):
    """State 0 known."""
    metric = np.full(tuple(shape) + (states,), KNOWN_OTHER, dtype=np.int32)
    metric[..., 0] = 0
    return metric


def uniform_state(shape, states):
    """Every state equally likely."""
    return np.zeros(tuple(shape) + (states,), dtype=np.int32)


# ------------------------------------------------------------------------------
# Window recursions shared by both SISOs
# ------------------------------------------------------------------------------
def forward(step_update, gamma, valid, alpha0):
    """Forward recursion over local steps.

    gamma is (B, 16, S, ...) per local step and valid (16, S) marks real steps.
    Returns alpha before every step (B, 16, S, states) and after the last
    real step of each engine (B, 16, states).
    """
    steps = gamma.shape[2]
    alpha = alpha0.copy()
    alphas = np.empty(alpha.shape[:2] + (steps,) + alpha.shape[2:], dtype=np.int32)
    for t in range(steps):
        alphas[:, :, t] = alpha
        updated = step_update(alpha, gamma[:, :, t])
        alpha = np.where(valid[None, :, t, None], updated, alpha)
    return alphas, alpha


def backward(step_update, gamma_win, valid_win, beta_start):
    """Backward recursions of every window at once.

    gamma_win is (B, 16, W, 32, ...), valid_win (16, W, 32) and beta_start
    (B, 16, W, states) the metric entering each window from its right.
    Returns beta after every step (B, 16, W, 32, states), meaning beta[t+1]
    seen by step t, and beta at the first step of each window.
    """
    beta = beta_start.copy()
    betas_next = np.empty(beta.shape[:3] + (code.WIN_LEN,) + beta.shape[3:], dtype=np.int32)
    for j in range(code.WIN_LEN - 1, -1, -1):
        betas_next[:, :, :, j] = beta
        updated = step_update(beta, gamma_win[:, :, :, j])
        beta = np.where(valid_win[None, :, :, j, None], updated, beta)
    return betas_next, beta


def build_window_starts(prev_first, batch, wins, states, last_known):
    """Metric entering each window's backward recursion, (B, 16, W, states).

    prev_first is the beta of the previous phase at the first step of every
    window, or None in the first phase. The last window of engine 15 starts
    known when last_known is set and uniform otherwise.
    """
    if prev_first is None:
        start = uniform_state((batch, code.ENGINES, wins), states)
    else:
        start = np.empty_like(prev_first)
        start[:, :, :-1] = prev_first[:, :, 1:]
        start[:, :-1, -1] = prev_first[:, 1:, 0]
        start[:, -1, -1] = uniform_state((batch,), states)
    if last_known:
        start[:, -1, -1] = known_state((batch,), states)
    return start


def build_alpha0(prev_end, batch, states):
    """Forward start metric of every engine, (B, 16, states)."""
    if prev_end is None:
        alpha0 = uniform_state((batch, code.ENGINES), states)
    else:
        alpha0 = np.empty_like(prev_end)
        alpha0[:, 1:] = prev_end[:, :-1]
    alpha0[:, 0] = known_state((batch,), states)
    return alpha0


def to_windows(x, wins):
    """(B, 16, S, ...) to (B, 16, W, 32, ...), padding idle steps."""
    pad = wins * code.WIN_LEN - x.shape[2]
    widths = [(0, 0)] * x.ndim
    widths[2] = (0, pad)
    x = np.pad(x, widths)
    return x.reshape(x.shape[:2] + (wins, code.WIN_LEN) + x.shape[3:])


def from_windows(x, steps):
    """Inverse of to_windows."""
    return x.reshape(x.shape[:2] + (-1,) + x.shape[4:])[:, :, :steps]


# ------------------------------------------------------------------------------
# Inner SISO tables
# ------------------------------------------------------------------------------
_inner_cache = {}


def inner_tables(m_code):
    """Input bits d[k] of every (s, v), extrinsic candidate lists, segment maps."""
    if m_code in _inner_cache:
        return _inner_cache[m_code]
    m = code.bits_per_symbol(m_code)
    big_m = code.m_of(m_code)
    values = np.arange(big_m)
    abits = (values[:, None] >> np.arange(m - 1, -1, -1)) & 1
    dbits = np.zeros((2, big_m, m), dtype=np.int64)
    for s in range(2):
        dbits[s, :, 0] = abits[:, 0] ^ s
        dbits[s, :, 1:] = abits[:, 1:] ^ abits[:, :-1]
    prior_weights = (1 - dbits).reshape(2 * big_m, m).T.astype(np.float32)

    # candidate lists per bit and value, s = 0 first, v ascending in each chunk
    chunks = big_m // 16
    cand = {}
    for k in range(m):
        for b in range(2):
            lists = []
            for c in range(chunks):
                idx = [s * big_m + v for s in range(2) for v in range(16 * c, 16 * c + 16)
                       if dbits[s, v, k] == b]
                if idx:
                    lists.append(idx)
            assert len({len(x) for x in lists}) == 1
            cand[k, b] = np.array(lists)

    # local step to codeword symbol
    firsts, sizes = code.inner_seg(m_code)
    steps = int(sizes.max())
    local = np.arange(steps)
    valid = local[None, :] < sizes[:, None]
    sym_index = np.where(valid, firsts[:, None] + local[None, :], 0)
    tables = dict(m=m, big_m=big_m, dbits=dbits, prior_weights=prior_weights,
                  cand=cand, steps=steps, valid=valid, sym_index=sym_index,
                  wins=code.windows(steps), firsts=firsts, sizes=sizes)
    _inner_cache[m_code] = tables
    return tables


def _inner_alpha_update(alpha, gam):
    # gam is (B, 16, s, e)
    x0 = alpha[..., 0:1] + gam[..., 0, :]
    x1 = alpha[..., 1:2] + gam[..., 1, :]
    return normalize(maxstar(x0, x1))


def _inner_beta_update(beta, gam):
    x0 = gam[..., :, 0] + beta[..., 0:1]
    x1 = gam[..., :, 1] + beta[..., 1:2]
    return normalize(maxstar(x0, x1))


# ------------------------------------------------------------------------------
# Inner SISO phase
# ------------------------------------------------------------------------------
def inner_gamma(counts, metric, prior, m_code):
    """Branch metrics gamma(s, v) of every symbol, (B, symbols, 2, M)."""
    tab = inner_tables(m_code)
    batch, symbols, big_m = counts.shape
    metric = np.asarray(metric, dtype=np.int32)
    chan = np.take_along_axis(metric, counts.reshape(batch, -1).astype(np.int64), axis=1)
    chan = chan.reshape(batch, symbols, 1, big_m)
    if prior is None:
        return np.broadcast_to(chan, (batch, symbols, 2, big_m)).astype(np.int32)
    lsym = prior.reshape(batch, symbols, tab["m"]).astype(np.float32)
    psum = np.rint(lsym @ tab["prior_weights"]).astype(np.int32)
    return chan + psum.reshape(batch, symbols, 2, big_m)


def inner_reduce(gamma):
    """Reduced metrics Gamma(s -> e), (B, symbols, 2, 2)."""
    batch, symbols, _, big_m = gamma.shape
    g = gamma.reshape(batch, symbols, 2, big_m // 16, 8, 2)
    partial = tree(np.moveaxis(g, 4, -1))
    return accumulate(np.moveaxis(partial, 3, -1))


def inner_phase(counts, metric, prior, m_code, state=None):
    """One inner phase.

    counts (B, symbols, M), metric (B, 16), prior (B, 16800) or None for the
    zero priors of the first phase, state the boundary metrics of the
    previous inner phase or None. Returns the extrinsic LLRs (B, 16800) and
    the boundary metrics for the next inner phase.
    """
    tab = inner_tables(m_code)
    counts = np.asarray(counts)
    batch, symbols, big_m = counts.shape
    m = tab["m"]

    # branch and reduced metrics
    gamma = inner_gamma(counts, metric, prior, m_code)
    red = inner_reduce(gamma)
    red_local = red[:, tab["sym_index"]]

    # forward
    alpha0 = build_alpha0(None if state is None else state["alpha_end"], batch, 2)
    alphas, alpha_end = forward(_inner_alpha_update, red_local, tab["valid"], alpha0)

    # backward
    wins = tab["wins"]
    beta_start = build_window_starts(None if state is None else state["beta_first"],
                                     batch, wins, 2, last_known=False)
    valid_win = to_windows(tab["valid"][None], wins)[0]
    betas_next, beta_first = backward(_inner_beta_update, to_windows(red_local, wins),
                                      valid_win, beta_start)
    betas_next = from_windows(betas_next, tab["steps"])

    # back to codeword symbol order
    valid = tab["valid"]
    sym = tab["sym_index"][valid]
    alpha_sym = np.empty((batch, symbols, 2), dtype=np.int32)
    beta_sym = np.empty((batch, symbols, 2), dtype=np.int32)
    alpha_sym[:, sym] = alphas[:, valid]
    beta_sym[:, sym] = betas_next[:, valid]

    # candidates and extrinsics
    ends = np.arange(big_m) & 1
    mu = (alpha_sym[:, :, :, None] + gamma + beta_sym[:, :, None, ends])
    mu = mu.reshape(batch, symbols, 2 * big_m)
    lsym = (np.zeros((batch, symbols, m), dtype=np.int32) if prior is None
            else prior.reshape(batch, symbols, m).astype(np.int32))
    ext = np.empty((batch, symbols, m), dtype=np.int32)
    for k in range(m):
        acc = [accumulate(tree(mu[:, :, tab["cand"][k, b]])) for b in range(2)]
        ext[:, :, k] = sat6(acc[0] - lsym[:, :, k] - acc[1])

    new_state = {"alpha_end": alpha_end, "beta_first": beta_first}
    return ext.reshape(batch, -1), new_state


# ------------------------------------------------------------------------------
# Outer SISO tables
# ------------------------------------------------------------------------------
TRANS_BITS = np.array([code.trans_bits(t >> 1, t & 1) for t in range(8)], dtype=np.int64)
TRANS_NEXT = np.array([code.next_state(t >> 1, t & 1) for t in range(8)], dtype=np.int64)
TRANS_FROM = np.arange(8) >> 1
INTO       = np.array([[t for t in range(8) if TRANS_NEXT[t] == s] for s in range(4)])
FROM       = INTO >> 1
OUT_ZERO   = np.array([t for t in range(8) if t & 1 == 0])
OUT_ONE    = np.array([t for t in range(8) if t & 1 == 1])
BIT_ZERO   = [np.array([t for t in range(8) if TRANS_BITS[t, j] == 0]) for j in range(3)]
BIT_ONE    = [np.array([t for t in range(8) if TRANS_BITS[t, j] == 1]) for j in range(3)]
GAMMA_W    = (1 - TRANS_BITS).T.astype(np.float32)

_outer_cache = {}


def outer_tables(rate_code):
    """Puncturing maps and segment sizes of the outer SISO."""
    if rate_code in _outer_cache:
        return _outer_cache[rate_code]
    step_idx, bit_idx = code.puncture_map(rate_code)
    steps = code.outer_seg_steps(rate_code)
    kept = np.zeros((code.steps_of(rate_code), 3), dtype=bool)
    kept[step_idx, bit_idx] = True
    tables = dict(step_idx=step_idx, bit_idx=bit_idx, steps=steps, kept=kept,
                  wins=code.windows(steps), pi=code.pi_table(),
                  valid=np.ones((code.ENGINES, steps), dtype=bool))
    _outer_cache[rate_code] = tables
    return tables


def _outer_alpha_update(alpha, gam):
    # gam is (B, 16, 8) in transition order
    x = alpha[..., FROM] + gam[..., INTO]
    return normalize(maxstar(x[..., 0], x[..., 1]))


def _outer_beta_update(beta, gam):
    x = gam + beta[..., TRANS_NEXT]
    return normalize(maxstar(x[..., 0::2], x[..., 1::2]))


# ------------------------------------------------------------------------------
# Outer SISO phase
# ------------------------------------------------------------------------------
def outer_phase(memory, rate_code, state=None):
    """One outer phase.

    memory (B, 16800) holds the inner extrinsics by address. Returns the new
    memory content (B, 16800), the hard decisions of every trellis step
    (B, L) and the boundary metrics for the next outer phase.
    """
    tab = outer_tables(rate_code)
    memory = np.asarray(memory, dtype=np.int32)
    batch = memory.shape[0]
    total = code.steps_of(rate_code)
    steps = tab["steps"]

    # branch metrics per step, zero for punctured bits
    lcoded = memory[:, tab["pi"]]
    lstep = np.zeros((batch, total, 3), dtype=np.int32)
    lstep[:, tab["step_idx"], tab["bit_idx"]] = lcoded
    gamma = np.rint(lstep.astype(np.float32) @ GAMMA_W).astype(np.int32)
    gamma_local = gamma.reshape(batch, code.ENGINES, steps, 8)

    # forward
    alpha0 = build_alpha0(None if state is None else state["alpha_end"], batch, 4)
    alphas, alpha_end = forward(_outer_alpha_update, gamma_local, tab["valid"], alpha0)

    # backward
    wins = tab["wins"]
    beta_start = build_window_starts(None if state is None else state["beta_first"],
                                     batch, wins, 4, last_known=True)
    valid_win = to_windows(tab["valid"][None], wins)[0]
    betas_next, beta_first = backward(_outer_beta_update, to_windows(gamma_local, wins),
                                      valid_win, beta_start)
    betas_next = from_windows(betas_next, steps)

    # candidates, extrinsics and decisions
    mu = alphas[..., TRANS_FROM] + gamma_local + betas_next[..., TRANS_NEXT]
    mu = mu.reshape(batch, total, 8)
    ext_step = np.zeros((batch, total, 3), dtype=np.int32)
    for j in range(3):
        a0 = tree(mu[..., BIT_ZERO[j]])
        a1 = tree(mu[..., BIT_ONE[j]])
        ext_step[..., j] = sat6(a0 - lstep[..., j] - a1)
    decisions = ((tree(mu[..., OUT_ZERO]) - tree(mu[..., OUT_ONE])) < 0).astype(np.uint8)

    new_memory = np.empty_like(memory)
    new_memory[:, tab["pi"]] = ext_step[:, tab["step_idx"], tab["bit_idx"]]
    new_state = {"alpha_end": alpha_end, "beta_first": beta_first}
    return new_memory, decisions, new_state
