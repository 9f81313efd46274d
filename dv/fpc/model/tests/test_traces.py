# ==============================================================================
# test_traces.py : hand-worked run traces through the cycle model
# ==============================================================================

import unittest

from cpd_fpc_model import regs
from cpd_fpc_model.regs import MODE_IDLE, MODE_OPEN

from tests.runs import Run, drives, offloads

TLM_EN = 1 << 20


def read(model, address):
    return model.read(address)[0]


def counter(model, name):
    return read(model, regs.CNT_BASE + 4 * regs.COUNTERS.index(name))


# -----------------------------------------------------------------------------
# Ticks, requests and OPEN values
# -----------------------------------------------------------------------------
class TickTest(unittest.TestCase):

    def test_request_and_open_at_the_tick(self):
        run = Run()
        run.write(10, regs.OPEN_X, 100)
        run.write(20, regs.MODE, MODE_OPEN)
        run.sample(100, 1000)
        run.write(228, regs.OPEN_X, 200)
        run.sample(228, 1000)
        run.write(356, regs.MODE, MODE_IDLE)
        run.sample(356, 1000)
        run.write(357, regs.MODE, MODE_OPEN)
        model, out = run.run(500)
        self.assertEqual(drives(out), ["F 160 0064 0000", "F 288 00c8 0000", "F 416 0000 0000"])
        self.assertEqual(offloads(out), ["O 162 0064 0000", "O 290 00c8 0000", "O 418 0000 0000"])
        self.assertEqual(read(model, regs.MODE), MODE_IDLE | 1 << 4)
        self.assertEqual(read(model, regs.LAST_SIGMA), 4000)

    def test_strobes_and_bad_mode(self):
        run = Run()
        run.write(10, regs.OPEN_X, 0x1234, 0x2)
        run.write(20, regs.MODE, 7)
        run.write(30, regs.MODE, MODE_OPEN, 0x2)
        run.sample(100, 10)
        model, out = run.run(200)
        self.assertEqual(drives(out), ["F 160 0000 0000"])
        self.assertEqual(model.read(regs.OPEN_X)[0], 0x1200)
        self.assertEqual(model.read(regs.MODE)[0], MODE_IDLE)
        self.assertEqual(model.read(0x214)[1], regs.SLVERR)
        self.assertEqual(model.read(regs.SECT_X)[0], 0x08080808)

    def test_timeout_at_the_limit(self):
        run = Run()
        run.write(10, regs.TICK_TO, 5)
        run.commit(11)
        run.sample(65923, 7, 8, 9, 10)
        model, out = run.run(66000)
        # reset ends in cycle 3, the first timeout is 65,536 cycles later and
        # the committed 128 counts from that boundary
        self.assertEqual(drives(out), ["F 65599 0000 0000", "F 65727 0000 0000",
                                       "F 65855 0000 0000", "F 65983 0000 0000"])
        self.assertEqual(offloads(out)[-1], "O 65985 0000 0000")
        self.assertEqual((counter(model, "TICK"), counter(model, "TIMEOUT"), counter(model, "DARK")),
                         (4, 3, 3))
        self.assertEqual(read(model, regs.LAST_SIGMA), 34)
        self.assertEqual(read(model, regs.TICK_TO), 128)

    def test_timeout_discards_partial_update(self):
        run = Run()
        run.write(10, regs.SPU, 2)
        run.write(11, regs.TICK_TO, 128)
        run.commit(12)
        run.sample(100, 1)
        run.sample(200, 100)
        run.sample(201, 100)
        # a sample in the timeout cycle starts the next update
        run.sample(356, 1000)
        run.sample(430, 1000)
        run.sample(431, 1000)
        model, out = run.run(555)
        self.assertEqual([line.split()[1] for line in drives(out)], ["160", "288", "416", "491"])
        self.assertEqual(read(model, regs.LAST_SIGMA), 12000)
        self.assertEqual(counter(model, "TIMEOUT"), 2)

    def test_overrun_window(self):
        run = Run()
        run.write(10, regs.IRQ_MASK, 1 << regs.ST_OVERRUN)
        for cycle in (100, 162, 163, 225, 226):
            run.sample(cycle, 50)
        model, out = run.run(400)
        self.assertEqual([line.split()[1] for line in drives(out)], ["160", "223", "286"])
        self.assertEqual(counter(model, "OVERRUN"), 2)
        self.assertEqual(counter(model, "TICK"), 3)
        # the overrun's status cycle is not fixed, so o_irq is open until the
        # settled cycle
        self.assertEqual(model.irq_segments, [(164, None), (226, 1)])


# -----------------------------------------------------------------------------
# Commit
# -----------------------------------------------------------------------------
class CommitTest(unittest.TestCase):

    def test_commit_timing_and_refusal(self):
        run = Run()
        run.write(5, regs.IRQ_MASK, 0xC0)
        run.write(10, regs.OUT_CFG, TLM_EN)
        run.write(12, regs.SPU, 1)
        run.commit(20)
        run.sample(100, 1000)
        run.commit(101)
        run.write(150, regs.STATUS, 0x80)
        run.sample(200, 1000)
        run.sample(201, 1000)
        run.commit(202)
        run.commit(203)
        run.sample(300, 1000)
        run.sample(301, 1000)
        model, out = run.run(400)
        self.assertEqual(drives(out), ["F 160 0000 0000", "F 261 0000 0000", "F 361 0000 0000"])
        self.assertEqual(out.beats[:2], [(262, 0x1F40, 0), (263, 1 << 40 | 1 << 38, 1)])
        self.assertEqual(out.beats[2:], [(362, 0x1F40, 0), (363, 2 << 40, 1)])
        self.assertEqual(model.irq_segments, [(103, 1), (152, 0), (204, 1)])
        self.assertEqual(read(model, regs.STATUS), 0xC0 | 1 << regs.ST_COMMIT_PENDING)

    def test_commit_in_boundary_cycle(self):
        run = Run()
        run.write(10, regs.SPU, 1)
        run.commit(100)
        run.sample(100, 1000)
        run.sample(228, 1000)
        run.sample(356, 1000)
        run.sample(357, 1000)
        model, out = run.run(500)
        # taken at the boundary of cycle 228, active from the update ending at 357
        self.assertEqual([line.split()[1] for line in drives(out)], ["160", "288", "417"])
        self.assertEqual(read(model, regs.LAST_SIGMA), 8000)
        self.assertEqual(read(model, regs.STATUS), 1 << regs.ST_COMMIT_DONE)


# -----------------------------------------------------------------------------
# Soft and hard reset
# -----------------------------------------------------------------------------
class ResetTest(unittest.TestCase):

    def test_soft_reset_span(self):
        run = Run()
        run.write(50, regs.OPEN_X, 77)
        run.write(51, regs.MODE, MODE_OPEN)
        run.sample(100, 1000)
        run.write(120, regs.CTRL, regs.CTRL_SRST, 1)
        run.sample(163, 1000)
        run.sample(164, 1000)
        run.write(300, regs.CTRL, regs.CTRL_SRST, 1)
        run.sample(301, 1000)
        run.sample(302, 1000)
        model, out = run.run(500)
        self.assertEqual(drives(out), ["F 160 004d 0000", "F 224 0000 0000", "F 362 0000 0000"])
        self.assertEqual(offloads(out), ["O 162 004d 0000", "O 226 0000 0000", "O 364 0000 0000"])
        self.assertEqual(read(model, regs.LAST_DRIVE), 0)

    def test_hard_reset_in_mid_tick(self):
        run = Run()
        run.write(10, regs.OPEN_X, 5)
        run.write(11, regs.MODE, MODE_OPEN)
        run.sample(100, 1000)
        run.reset(130, 5)
        run.sample(132, 1000)
        run.sample(135, 1000)
        model, out = run.run(300)
        self.assertEqual(drives(out), ["F 195 0000 0000"])
        self.assertEqual(offloads(out), ["O 197 0000 0000"])
        self.assertEqual(counter(model, "TICK"), 1)


# -----------------------------------------------------------------------------
# Telemetry FIFO
# -----------------------------------------------------------------------------
class TelemetryTest(unittest.TestCase):

    def run_backpressure(self, ready_from):
        run = Run()
        run.write(5, regs.OUT_CFG, TLM_EN)
        run.commit(6)
        run.ready(0, 0)
        for index in range(12):
            run.sample(100 + 128 * index, 500)
        run.ready(ready_from, 1)
        run.ready(1313, 0)
        run.ready(1600, 1)
        return run.run(1750)

    def test_second_beat_in_write_cycle_counts_as_held(self):
        model, out = self.run_backpressure(1311)
        numbers = [data >> 40 for cycle, data, last in out.beats if last]
        self.assertEqual(out.beats[:2], [(1311, 2000, 0), (1312, 1 << 40 | 1 << 38, 1)])
        self.assertEqual([cycle for cycle, _, _ in out.beats[2:18]], list(range(1600, 1616)))
        self.assertEqual(numbers, [1, 2, 3, 4, 5, 6, 7, 8, 10])
        self.assertEqual(counter(model, "TLM_DROP"), 2)

    def test_record_written_after_a_free_slot(self):
        model, out = self.run_backpressure(1310)
        numbers = [data >> 40 for cycle, data, last in out.beats if last]
        self.assertEqual(numbers, [1, 2, 3, 4, 5, 6, 7, 8, 9])
        self.assertEqual(out.beats[2:4], [(1312, 2000, 0), (1600, 2 << 40, 1)])
        self.assertEqual(counter(model, "TLM_DROP"), 2)

    def test_soft_reset_keeps_presented_record(self):
        run = Run()
        run.write(5, regs.OUT_CFG, TLM_EN)
        run.commit(6)
        run.ready(0, 0)
        for index in range(4):
            run.sample(100 + 128 * index, 500)
        run.write(600, regs.CTRL, regs.CTRL_SRST, 1)
        run.ready(700, 1)
        model, out = run.run(800)
        self.assertEqual([(cycle, last) for cycle, _, last in out.beats], [(700, 0), (701, 1)])
        self.assertEqual(out.beats[1][1] >> 40, 1)


if __name__ == "__main__":
    unittest.main()
