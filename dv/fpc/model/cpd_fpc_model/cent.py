# ==============================================================================
# cent.py : dark offsets, reciprocal and centroid ratios
# ==============================================================================

from .arith import sat

SEED_BITS = 12
SEEDS     = tuple((2 * (1 << SEED_BITS) * 256 + (256 + 2 * i + 1)) // (2 * (256 + 2 * i + 1))
                  for i in range(128))


# -----------------------------------------------------------------------------
# Reciprocal
# -----------------------------------------------------------------------------
def normalize(sigma):
    """Leading-one position p and the Q1.23 mantissa m of a sum."""
    lead = sigma.bit_length() - 1
    return lead, (sigma << (29 - lead)) >> 6


def reciprocal(mantissa):
    seed = SEEDS[(mantissa >> 16) & 0x7F]
    product = mantissa * seed
    correction = ((1 << 36) - product) >> 12
    return (seed * correction + (1 << 14)) >> 15


def ratio(value, recip, lead):
    return sat((value * recip + (1 << (lead + 4))) >> (lead + 5), 16)


# -----------------------------------------------------------------------------
# Centroid of a tick
# -----------------------------------------------------------------------------
class Centroid:
    __slots__ = ("timeout", "dark", "sigma", "ex", "ey")

    def __init__(self, timeout, dark, sigma, ex, ey):
        self.timeout = timeout
        self.dark = dark
        self.sigma = sigma
        self.ex = ex
        self.ey = ey


def centroid(sums, loop):
    """Centroid of an update's sums, or of a timeout tick when sums is None."""
    if sums is None:
        return Centroid(True, True, 0, 0, 0)
    a, b, c, d = (max(total - dark, 0) for total, dark in zip(sums, loop.dark))
    sigma = a + b + c + d
    if sigma < loop.sig_min:
        return Centroid(False, True, sigma, 0, 0)
    lead, mantissa = normalize(sigma)
    recip = reciprocal(mantissa)
    return Centroid(False, False, sigma,
                    ratio((a + d) - (b + c), recip, lead),
                    ratio((a + b) - (c + d), recip, lead))
