# ==============================================================================
# scalar_siso.py : step-by-step SISO phases for cross-checking
# ==============================================================================

from cpd_model import code

CORR = (3, 2, 2, 2, 1, 1, 1, 1, 0)


def maxstar(a, b):
    return max(a, b) + CORR[min(abs(a - b), 8)]


def tree(values):
    if len(values) == 1:
        return values[0]
    half = len(values) // 2
    return maxstar(tree(values[:half]), tree(values[half:]))


def accumulate(parts):
    present = [p for p in parts if p is not None]
    acc = present[0]
    for p in present[1:]:
        acc = maxstar(acc, p)
    return acc


def sat6(x):
    return max(-31, min(31, x))


def normalize(metrics):
    return [max(-512, min(511, x - metrics[0])) for x in metrics]


def known(states):
    return [0] + [-128] * (states - 1)


# ------------------------------------------------------------------------------
# Segment walk shared by both SISOs
# ------------------------------------------------------------------------------
def run_segments(sizes, states, alpha_step, beta_step, output, prev, last_known):
    """Walk every engine's forward pass and per-window backward passes.

    prev is None in the first phase, else the (alpha_end, beta_first) lists
    of the previous phase. output(engine, local, alpha, beta_next) is called
    for every real step.
    """
    alpha_end = []
    beta_first = []
    for engine, size in enumerate(sizes):
        wins = code.windows(max(sizes))
        if engine == 0:
            alpha = known(states)
        elif prev is None:
            alpha = [0] * states
        else:
            alpha = list(prev[0][engine - 1])
        alphas = []
        for local in range(size):
            alphas.append(alpha)
            alpha = alpha_step(engine, local, alpha)
        alpha_end.append(alpha)

        firsts = []
        for w in range(wins):
            if w < wins - 1:
                beta = [0] * states if prev is None else list(prev[1][engine][w + 1])
            elif engine < len(sizes) - 1:
                beta = [0] * states if prev is None else list(prev[1][engine + 1][0])
            else:
                beta = known(states) if last_known else [0] * states
            for local in range(min(size, 32 * w + 32) - 1, 32 * w - 1, -1):
                output(engine, local, alphas[local], beta)
                beta = beta_step(engine, local, beta)
            firsts.append(beta)
        beta_first.append(firsts)
    return alpha_end, beta_first


# ------------------------------------------------------------------------------
# Inner SISO
# ------------------------------------------------------------------------------
def inner_phase(counts, metric, memory, m_code, prev):
    """One inner phase of one codeword. memory is None for zero priors."""
    m = code.bits_per_symbol(m_code)
    big_m = code.m_of(m_code)
    firsts, sizes = code.inner_seg(m_code)
    prior = [0] * code.CW_BITS if memory is None else list(memory)
    out = [None] * code.CW_BITS

    def input_bits(s, v):
        a = [(v >> (m - 1 - k)) & 1 for k in range(m)]
        return [a[0] ^ s] + [a[k] ^ a[k - 1] for k in range(1, m)]

    dbits_table = {(s, v): input_bits(s, v) for s in range(2) for v in range(big_m)}

    def dbits(s, v):
        return dbits_table[s, v]

    gamma_cache = {}

    def gamma(i, s, v):
        if (i, s, v) not in gamma_cache:
            d = dbits(s, v)
            gamma_cache[i, s, v] = (metric[counts[i][v]]
                                    + sum(prior[m * i + k] for k in range(m) if d[k] == 0))
        return gamma_cache[i, s, v]

    cache = {}

    def reduced(i):
        if i not in cache:
            red = [[0, 0], [0, 0]]
            for s in range(2):
                for e in range(2):
                    parts = [tree([gamma(i, s, v) for v in range(16 * c, 16 * c + 16) if v & 1 == e])
                             for c in range(big_m // 16)]
                    red[s][e] = accumulate(parts)
            cache[i] = red
        return cache[i]

    def alpha_step(engine, local, alpha):
        red = reduced(firsts[engine] + local)
        return normalize([maxstar(alpha[0] + red[0][e], alpha[1] + red[1][e]) for e in range(2)])

    def beta_step(engine, local, beta):
        red = reduced(firsts[engine] + local)
        return normalize([maxstar(red[s][0] + beta[0], red[s][1] + beta[1]) for s in range(2)])

    def output(engine, local, alpha, beta):
        i = firsts[engine] + local
        for k in range(m):
            acc = []
            for b in range(2):
                parts = []
                for c in range(big_m // 16):
                    cands = [alpha[s] + gamma(i, s, v) + beta[v & 1]
                             for s in range(2) for v in range(16 * c, 16 * c + 16)
                             if dbits(s, v)[k] == b]
                    parts.append(tree(cands) if cands else None)
                acc.append(accumulate(parts))
            out[m * i + k] = sat6(acc[0] - prior[m * i + k] - acc[1])

    state = run_segments(list(sizes), 2, alpha_step, beta_step, output, prev, last_known=False)
    return out, state


# ------------------------------------------------------------------------------
# Outer SISO
# ------------------------------------------------------------------------------
def outer_phase(memory, rate_code, prev):
    """One outer phase of one codeword."""
    steps = code.outer_seg_steps(rate_code)
    pi = code.pi_table()
    step_idx, bit_idx = code.puncture_map(rate_code)
    coded = {}
    for x in range(code.CW_BITS):
        coded[int(step_idx[x]), int(bit_idx[x])] = x
    out = [None] * code.CW_BITS
    decisions = [0] * code.steps_of(rate_code)

    kept_list = [[(j, coded[t, j]) for j in range(3) if (t, j) in coded]
                 for t in range(code.steps_of(rate_code))]

    def kept(t):
        return kept_list[t]

    gamma_cache = {}

    def gamma(t, state, u):
        if (t, state, u) not in gamma_cache:
            p = code.trans_bits(state, u)
            gamma_cache[t, state, u] = sum(memory[pi[x]] for j, x in kept(t) if p[j] == 0)
        return gamma_cache[t, state, u]

    def alpha_step(engine, local, alpha):
        t = engine * steps + local
        new = []
        for target in range(4):
            cands = [alpha[s] + gamma(t, s, u) for s in range(4) for u in range(2)
                     if code.next_state(s, u) == target]
            new.append(maxstar(cands[0], cands[1]))
        return normalize(new)

    def beta_step(engine, local, beta):
        t = engine * steps + local
        return normalize([maxstar(gamma(t, s, 0) + beta[code.next_state(s, 0)],
                                  gamma(t, s, 1) + beta[code.next_state(s, 1)])
                          for s in range(4)])

    def output(engine, local, alpha, beta):
        t = engine * steps + local
        mu = [alpha[tr >> 1] + gamma(t, tr >> 1, tr & 1) + beta[code.next_state(tr >> 1, tr & 1)]
              for tr in range(8)]
        for j, x in kept(t):
            a = [tree([mu[tr] for tr in range(8) if code.trans_bits(tr >> 1, tr & 1)[j] == b])
                 for b in range(2)]
            out[pi[x]] = sat6(a[0] - memory[pi[x]] - a[1])
        u0 = tree([mu[tr] for tr in range(8) if tr & 1 == 0])
        u1 = tree([mu[tr] for tr in range(8) if tr & 1 == 1])
        decisions[t] = 1 if u0 - u1 < 0 else 0

    state = run_segments([steps] * code.ENGINES, 4, alpha_step, beta_step, output, prev,
                         last_known=True)
    return out, decisions, state
