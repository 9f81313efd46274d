# ==============================================================================
# runs.py : small run traces built in the tests
# ==============================================================================

from cpd_fpc_model import regs
from cpd_fpc_model.top import Model
from cpd_fpc_model.trace import parse_run_lines


class Run:
    """A run trace written line by line, starting with a reset of 4 cycles."""

    def __init__(self, reset=4):
        self.lines = [f"R 0 {reset}", "T 0 1"]

    def reset(self, cycle, cycles):
        self.lines.append(f"R {cycle} {cycles}")

    def ready(self, cycle, value):
        self.lines.append(f"T {cycle} {value}")

    def write(self, cycle, address, data, strobe=0xF):
        self.lines.append(f"W {cycle} {address:03x} {data & 0xFFFFFFFF:08x} {strobe:x}")

    def sample(self, cycle, a, b=None, c=None, d=None):
        b, c, d = (a if b is None else b), (a if c is None else c), (a if d is None else d)
        self.lines.append(f"S {cycle} {a} {b} {c} {d}")

    def commit(self, cycle):
        self.write(cycle, regs.CTRL, regs.CTRL_COMMIT, 1)

    def run(self, end):
        self.lines.append(f"E {end}")
        model = Model()
        outputs = model.run(parse_run_lines(sorted(self.lines, key=cycle_key), "run"))
        return model, outputs


def cycle_key(line):
    # the reset and tready records of a cycle come first, as in a bench trace
    kind, cycle = line.split()[:2]
    return int(cycle), "RTSWE".index(kind)


def drives(outputs):
    return [f"F {cycle} {x:04x} {y:04x}" for cycle, x, y in outputs.drives]


def offloads(outputs):
    return [f"O {cycle} {x:04x} {y:04x}" for cycle, x, y in outputs.offloads]
