# ==============================================================================
# law.py : setpoint, matrix, biquad sections and drive stage
# ==============================================================================

from .arith import clamp, sat


# -----------------------------------------------------------------------------
# Control law
# -----------------------------------------------------------------------------
class Law:
    """Section states, base and output of both axes."""

    def __init__(self):
        self.clear()
        self.v = [0, 0]

    def clear(self):
        # per axis and section: x1, x2, y1, y2
        self.states = [[[0, 0, 0, 0] for _ in range(4)] for _ in range(2)]
        self.base = [0, 0]
        self.v = [0, 0]

    def load(self, last):
        self.states = [[[0, 0, 0, 0] for _ in range(4)] for _ in range(2)]
        self.base = list(last)
        self.v = list(last)

    def run(self, loop, ex, ey, over_hi, under_lo):
        """One law update. Returns (v, errors, new states) without writing them."""
        errors = (ex - loop.setpoint[0], ey - loop.setpoint[1])
        m00, m01, m10, m11 = loop.matrix
        inputs = (sat((m00 * errors[0] + m01 * errors[1] + (1 << 14)) >> 15, 24),
                  sat((m10 * errors[0] + m11 * errors[1] + (1 << 14)) >> 15, 24))
        outputs = []
        states = []
        for axis in range(2):
            u = inputs[axis]
            x = u
            axis_states = []
            for (shift, bypass, integ, coefs), (x1, x2, y1, y2) in zip(loop.sections[axis],
                                                                      self.states[axis]):
                if bypass:
                    axis_states.append([0, 0, 0, 0])
                    continue
                held = integ and (abs(u) <= loop.int_db
                                  or over_hi[axis] and x > 0 or under_lo[axis] and x < 0)
                xin = 0 if held else x
                b0, b1, b2, a1, a2 = coefs
                acc = b0 * xin + b1 * x1 + b2 * x2 - a1 * y1 - a2 * y2
                y = sat((acc + (1 << (14 + shift))) >> (15 + shift), 24)
                axis_states.append([xin, x1, y, y1])
                x = y
            states.append(axis_states)
            outputs.append(sat(self.base[axis] + ((x + (1 << 7)) >> 8), 16))
        return outputs, errors, states


# -----------------------------------------------------------------------------
# Drive stage
# -----------------------------------------------------------------------------
def drive_stage(target, last, low, high, slew):
    over_hi = target > high
    under_lo = target < low
    slewed = clamp(target, last - slew, last + slew)
    return min(max(slewed, low), high), over_hi, under_lo
