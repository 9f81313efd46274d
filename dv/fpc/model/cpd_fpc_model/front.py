# ==============================================================================
# front.py : sample accumulation, update boundaries and timeout
# ==============================================================================

FPC_BUSY = 62

TICK_UPDATE  = "update"
TICK_TIMEOUT = "timeout"
OVERRUN      = "overrun"


class Front:
    """Sums of the update in progress and the tick timer."""

    def __init__(self, loop, reference):
        self.restart(loop, reference)
        self.busy_until = -1

    def restart(self, loop, reference):
        self.samples = loop.samples
        self.tick_to = loop.tick_to
        self.count = 0
        self.sums = [0, 0, 0, 0]
        self.reference = reference

    def deadline(self):
        return self.reference + self.tick_to

    def take(self, loop):
        self.samples = loop.samples
        self.tick_to = loop.tick_to

    def cycle(self, cycle, sample):
        """Boundary of a cycle: (kind, sums) or None when there is none.

        The sums of a timeout tick are None. A sample in the timeout cycle
        starts the next update, and is returned as the third member so that
        the caller can start it under the D taken at this boundary.
        """
        due = cycle - self.reference >= self.tick_to
        if sample is not None:
            sums = self.sums
            sums[0] += sample[0]
            sums[1] += sample[1]
            sums[2] += sample[2]
            sums[3] += sample[3]
            self.count += 1
            if self.count >= self.samples:
                self.count = 0
                self.sums = [0, 0, 0, 0]
                if cycle <= self.busy_until:
                    return OVERRUN, sums, None
                return TICK_UPDATE, sums, None
            if due:
                self.count = 0
                self.sums = [0, 0, 0, 0]
                return TICK_TIMEOUT, None, sample
            return None
        if due:
            self.count = 0
            self.sums = [0, 0, 0, 0]
            return TICK_TIMEOUT, None, None
        return None

    def tick(self, cycle):
        self.reference = cycle
        self.busy_until = cycle + FPC_BUSY

    def start_with(self, sample):
        """First sample of an update, taken in a timeout cycle.

        Under a D of one that update would complete in the timeout cycle, so
        its sample is discarded.
        """
        if self.samples > 1:
            self.sums = list(sample)
            self.count = 1
