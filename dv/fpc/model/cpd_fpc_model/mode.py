# ==============================================================================
# mode.py : mode state machine and scan spiral
# ==============================================================================

from .regs import MODE_HOLD, MODE_IDLE, MODE_OPEN, MODE_SCAN, MODE_TRACK

MAX_RINGS = 63


# -----------------------------------------------------------------------------
# Scan spiral
# -----------------------------------------------------------------------------
def spiral_points(rings):
    """Offsets of the spiral out to a number of rings, (2R + 1)^2 points."""
    count = (2 * rings + 1) ** 2
    points = [(0, 0)]
    x = y = 0
    leg = 1
    turns = ((1, 0), (0, 1), (-1, 0), (0, -1))
    direction = 0
    while len(points) < count:
        for _ in range(2):
            dx, dy = turns[direction]
            for _ in range(leg):
                x += dx
                y += dy
                points.append((x, y))
            direction = (direction + 1) % 4
        leg += 1
    return points[:count]


SPIRAL = spiral_points(MAX_RINGS)


# -----------------------------------------------------------------------------
# Mode unit
# -----------------------------------------------------------------------------
class Decision:
    __slots__ = ("mode", "load", "acq", "los", "scan_fail", "point")

    def __init__(self):
        self.mode = MODE_IDLE
        self.load = False
        self.acq = False
        self.los = False
        self.scan_fail = False
        self.point = (0, 0)


class ModeUnit:

    def __init__(self):
        self.clear()

    def clear(self):
        self.mode = MODE_IDLE
        self.los_hold = False
        self.acq_count = 0
        self.loss_count = 0
        self.dwell_count = 0
        self.hold_count = 0
        self.point = 0

    def enter(self, mode, decision, loss=False, keep=False):
        self.mode = mode
        self.acq_count = 0
        self.loss_count = 0
        self.dwell_count = 0
        self.hold_count = 0
        if mode == MODE_TRACK:
            decision.acq = True
            decision.load = not keep
        elif mode == MODE_SCAN:
            self.point = 0
        elif mode == MODE_HOLD:
            self.los_hold = loss
            decision.los = loss
        if mode != MODE_HOLD:
            self.los_hold = False

    def tick(self, loop, request, dark, good):
        """Transitions of one tick. The current mode afterwards is the tick's."""
        decision = Decision()
        if request is not None:
            self.enter(request, decision)
        elif self.mode == MODE_TRACK:
            self.loss_count = self.loss_count + 1 if dark else 0
            if self.loss_count >= max(loop.los_n, 1):
                self.enter(MODE_HOLD, decision, loss=True)
        elif self.mode == MODE_SCAN:
            self.acq_count = self.acq_count + 1 if good else 0
            if self.acq_count >= max(loop.acq_n, 1):
                self.enter(MODE_TRACK, decision)
            elif self.acq_count == 0:
                self.dwell_count += 1
                if self.dwell_count >= max(loop.scan_dwell, 1):
                    self.dwell_count = 0
                    self.point += 1
                    if self.point >= (2 * loop.scan_rings + 1) ** 2:
                        decision.scan_fail = True
                        self.point = 0
                        if not loop.scan_restart:
                            self.enter(MODE_IDLE, decision)
        elif self.mode == MODE_HOLD:
            self.acq_count = self.acq_count + 1 if good else 0
            if self.acq_count >= max(loop.acq_n, 1):
                self.enter(MODE_TRACK, decision, keep=self.los_hold)
            else:
                self.hold_count += 1
                if loop.hold_max and self.hold_count >= loop.hold_max:
                    self.enter(MODE_SCAN if loop.hold_to_scan else MODE_IDLE, decision)
        decision.mode = self.mode
        decision.point = SPIRAL[self.point]
        return decision
