# ==============================================================================
# plant.py : mirror and spot of the reference loop, for model runs
# ==============================================================================

import json
import math
import os

import numpy as np

from cpd_fpc_model import regs

CASES = os.path.join(os.path.dirname(__file__), "..", "..", "..", "tests", "cases", "fpc")
UPDATE_CYCLES = 128


def reference():
    with open(os.path.join(CASES, "ref_controller.json"), encoding="utf-8") as handle:
        return json.load(handle)


def phi(value):
    return 0.5 * (1 + math.erf(value / math.sqrt(2)))


class Mirror:
    """Both axes of the mirror, in drive LSB, one update a step."""

    def __init__(self, ref):
        discrete = ref["plant_discrete"]
        self.ad = np.array(discrete["Ad"])
        self.bd = np.array(discrete["Bd"])[:, 0]
        self.c = np.array(discrete["C"])[0]
        self.states = [np.zeros(2), np.zeros(2)]

    def deflection(self):
        return [float(self.c @ state) for state in self.states]

    def step(self, applied):
        self.states = [self.ad @ state + self.bd * drive for state, drive in zip(self.states, applied)]


def quadrants(x, y, spot):
    """Noise-free intensities of a spot at (x, y) sigma."""
    fx, fy = phi(x), phi(y)
    fractions = (fx * fy, (1 - fx) * fy, (1 - fx) * (1 - fy), fx * (1 - fy))
    signal = spot["signal_counts"]
    background = spot["background_counts"]
    return [min(max(int(round(signal * fraction + background)), 0), spot["sample_max"])
            for fraction in fractions]


def setup_lines(ref, start=10):
    """Reset, tready and the reference loop set with its commit."""
    lines = ["R 0 4", "T 0 1"]
    cycle = start
    for register in ref["registers"]:
        lines.append(f"W {cycle} {register['address']:03x} {register['value']:08x} f")
        cycle += 3
    lines.append(f"W {cycle} {regs.CTRL:03x} {regs.CTRL_COMMIT:08x} 1")
    return lines, cycle + 10
