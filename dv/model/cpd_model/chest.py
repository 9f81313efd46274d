# =============================================================================
# chest.py : per-codeword channel estimate and metric table
# =============================================================================

import math
from dataclasses import dataclass

import numpy as np

# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------
METRIC_MAX = 63
SLOPE_MAX  = 4095
EST_MAX    = 65535
CNS        = (31957, 39946, 47935, 55924)
CNB        = (63913, 39946, 23967, 13981)


def _round(value):
    return int(math.floor(value + 0.5))


MANT   = tuple(_round(64 * math.log2(1 + (2 * f + 1) / 128)) for f in range(64))
LAMBDA = tuple(min(SLOPE_MAX, _round(256 * math.log1p(2.0 ** ((q - 64) / 8)))) for q in range(256))


def log64(value):
    """L(V) = 64*p + MANT[f] for V >= 1, in units of 1/64 octave."""
    position = value.bit_length() - 1
    fraction = ((value << 6) >> position) & 0x3F
    return 64 * position + MANT[fraction]


# -----------------------------------------------------------------------------
# Estimate
# -----------------------------------------------------------------------------
@dataclass
class Estimate:
    data_sum:  int
    guard_sum: int
    index:     int
    metric:    np.ndarray
    ns:        int
    nb:        int


def estimate(data_sum, guard_sum, m_code):
    """Metric table and status estimates from the codeword sums S_d and S_g."""
    excess = max(data_sum - 4 * guard_sum, 1)
    background = max(guard_sum, 1)
    if data_sum <= 4 * guard_sum:
        index = 0
    else:
        ratio = log64(excess) - log64(background) + 64 * (m_code + 2)
        index = min(255, max(0, ((ratio + 4) >> 3) + 64))
    slope = LAMBDA[index]
    metric = np.array([min(METRIC_MAX, (k * slope + 32) >> 6) for k in range(16)], dtype=np.int64)
    ns = min(EST_MAX, (excess * CNS[m_code] + (1 << 18)) >> 19)
    nb = min(EST_MAX, (background * CNB[m_code] + (1 << 17)) >> 18)
    return Estimate(data_sum, guard_sum, index, metric, ns, nb)


def estimate_symbols(symbols, m_code):
    """Estimate over a codeword's symbols (rx.Symbol objects)."""
    data_sum = sum(int(s.counts[:s.data].sum()) for s in symbols)
    guard_sum = sum(s.guard_sum() for s in symbols)
    return estimate(data_sum, guard_sum, m_code)
