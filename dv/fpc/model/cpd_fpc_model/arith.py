# ==============================================================================
# arith.py : saturation, rounding shifts and word packing
# ==============================================================================


def sat(value, bits):
    high = (1 << (bits - 1)) - 1
    if value > high:
        return high
    low = -(1 << (bits - 1))
    if value < low:
        return low
    return value


def round_shift(value, shift):
    """Arithmetic shift right with the half-up rounding constant added."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def unsigned(value, bits):
    return value & ((1 << bits) - 1)


def clamp(value, low, high):
    return min(max(value, low), high)
