# ==============================================================================
# test_loop.py : reference controller in closed loop, and model speed
# ==============================================================================

import math
import os
import tempfile
import time
import unittest

import numpy as np

from cpd_fpc_model import regs
from cpd_fpc_model.replay import replay
from cpd_fpc_model.top import Model
from cpd_fpc_model.trace import parse_run_lines

from tests.plant import UPDATE_CYCLES, Mirror, quadrants, reference, setup_lines

RATE        = 40000
UPDATES     = 24000
SETTLE      = 8000
TONE_X      = (10.0, 2.0)
TONE_Y      = (100.0, 0.5)
SPEED_TICKS = 50000


def closed_loop(ref, updates, tones):
    """Run the model against the mirror. Returns the spot positions in sigma."""
    model = Model()
    mirror = Mirror(ref)
    spot = ref["plant"]["spot"]
    scale = spot["drive_lsb_per_sigma"]
    lines, cycle = setup_lines(ref)
    first = cycle + 400
    positions = np.zeros((updates, 2))

    def trace():
        yield from parse_run_lines(lines + [f"S {first - 256} 0 0 0 0",
                                            f"S {first - 128} 0 0 0 0",
                                            f"W {first - 100} {regs.MODE:03x} {regs.MODE_TRACK:08x} 1"],
                                   "setup", partial=True)
        applied = [0, 0]
        for update in range(updates):
            deflection = mirror.deflection()
            time_s = update / RATE
            position = [deflection[axis] / scale
                        + amplitude * math.sin(2 * math.pi * frequency * time_s)
                        for axis, (frequency, amplitude) in enumerate(tones)]
            positions[update] = position
            cycle = first + update * UPDATE_CYCLES
            yield cycle, [("S", quadrants(position[0], position[1], spot))]
            issued = [int(word) for word in model.last]
            mirror.step(applied)
            applied = issued
        yield first + updates * UPDATE_CYCLES + 200, [("E", [])]

    model.run(trace())
    return positions


def tone_amplitude(samples, frequency):
    times = np.arange(len(samples)) / RATE
    phase = 2 * np.pi * frequency * times
    return 2 * abs(np.mean(samples * np.exp(-1j * phase)))


class ReferenceLoopTest(unittest.TestCase):

    def test_disturbance_rejection(self):
        ref = reference()
        positions = closed_loop(ref, UPDATES, (TONE_X, TONE_Y))
        tail = positions[SETTLE:]
        attenuation = []
        for axis, (frequency, amplitude) in enumerate((TONE_X, TONE_Y)):
            residual = tone_amplitude(tail[:, axis], frequency)
            attenuation.append(20 * math.log10(amplitude / max(residual, 1e-12)))
        predicted = ref["predicted"]["attenuation_db"]
        print(f"\nmodel loop: {attenuation[0]:.1f} dB at 10 Hz (predicted {predicted['10']}), "
              f"{attenuation[1]:.1f} dB at 100 Hz (predicted {predicted['100']})")
        self.assertGreaterEqual(attenuation[0], 40.0)
        self.assertGreaterEqual(attenuation[1], 20.0)
        self.assertLess(abs(attenuation[0] - predicted["10"]), 3.0)
        self.assertLess(abs(attenuation[1] - predicted["100"]), 3.0)


class SpeedTest(unittest.TestCase):

    def test_replay_speed(self):
        ref = reference()
        rng = np.random.default_rng(11)
        lines, cycle = setup_lines(ref)
        first = cycle + 200
        lines.append(f"W {first - 100} {regs.MODE:03x} {regs.MODE_TRACK:08x} 1")
        ready = 1
        for tick in range(SPEED_TICKS):
            cycle = first + tick * UPDATE_CYCLES
            x, y = rng.normal(0, 0.05, size=2)
            a, b, c, d = quadrants(x, y, ref["plant"]["spot"])
            lines.append(f"S {cycle} {a} {b} {c} {d}")
            if tick % 7 == 0:
                ready ^= 1
                lines.append(f"T {cycle + 70} {ready}")
        end = first + SPEED_TICKS * UPDATE_CYCLES + 500
        lines.append(f"E {end}")
        with tempfile.TemporaryDirectory() as folder:
            trace = os.path.join(folder, "trace.txt")
            expected = os.path.join(folder, "expected.txt")
            with open(trace, "w", encoding="ascii") as handle:
                handle.write("\n".join(lines) + "\n")
            start = time.monotonic()
            with open(os.devnull, "w") as sink:
                replay(trace, os.devnull, expected, out=sink)
            elapsed = time.monotonic() - start
            with open(os.devnull, "w") as sink:
                mismatches = replay(trace, expected, out=sink)
        print(f"\nmodel speed: {SPEED_TICKS} ticks, {end} cycles in {elapsed:.1f} s, "
              f"{SPEED_TICKS / elapsed:.0f} ticks/s")
        self.assertEqual(mismatches, [])
        self.assertLess(elapsed, 60.0)


if __name__ == "__main__":
    unittest.main()
