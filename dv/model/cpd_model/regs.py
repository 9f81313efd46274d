# =============================================================================
# regs.py : register map checks and expected counter values
# =============================================================================

import numpy as np

from . import code
from . import records

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
ID          = 0x000
VERSION     = 0x004
CTRL        = 0x008
ERROR       = 0x00C
FT_RATE     = 0x010
FT_PHASE    = 0x014
FT_START    = 0x018
FT_ARM      = 0x01C
FM_MODE     = 0x020
LOOP_GAIN   = 0x030
LOCK_THR    = 0x034
LOS         = 0x038
ACQ_DETECT  = 0x040
ACQ_SYNC    = 0x044
STATUS      = 0x080
TIMEBASE    = 0x084
BURST_NUM   = 0x088
CNT_CLEAR   = 0x0F0
CNT_BASE    = 0x100

ID_VALUE    = 0x43504430
OKAY        = 0
SLVERR      = 2
SRST_CYCLES = 16

# An access takes 3 cycles in the testbench when the slave is ready at once
ACCESSES      = ("rd", "rd1", "wr", "wrs", "wr1", "rw1")
ACCESS_CYCLES = 4

COUNTERS = ("EVENTS", "WIN_ERRORS", "BURSTS", "SYNCS", "SYNC_MISSES", "HDR_CORRECTED",
            "HDR_FAILED", "CW_ACCEPTED", "CW_DECODED", "CRC_PASSED", "CRC_FAILED",
            "ITERATIONS", "CW_DROPPED", "BURSTS_DROPPED", "TRUNCATED", "REC_OVERFLOW",
            "CW_DISCARDED", "DEC_BUSY")

# RW registers with their reset value and writable bits
PLAIN_RW = {
    FT_RATE:    (0x08000000, 0xFFFFFFFF),
    FT_PHASE:   (0x00000000, 0xFFFFFFFF),
    FT_START:   (0x00000000, 0xFFFFFFFF),
    LOOP_GAIN:  (0x00000B09, 0x00000F0F),
    LOCK_THR:   (0x00000200, 0x0000FFFF),
    LOS:        (0x00000218, 0x00000FFF),
    ACQ_DETECT: (0x00100020, 0x00FF0FFF),
    ACQ_SYNC:   (0x01900E74, 0x03FFFFFF),
}
FM_MODE_RESET = 0x00000008
FM_MODE_BITS  = 0x000007FF

# Reserved blocks read zero with OKAY, every other unlisted address is unmapped
RESERVED = [0x03C] + list(range(0x048, 0x080, 4))
UNMAPPED = [0x024, 0x028, 0x02C, 0x08C, 0x090, 0x0EC, 0x0F4, 0x0F8, 0x0FC, 0x148, 0x14C,
            0x200, 0x800, 0xFFC]

STATUS_STATE       = 0x00000007
STATUS_ARM_PENDING = 0x00000010
STATUS_SRST_ACTIVE = 0x00000020
STATUS_FIELDS      = 0x001FFF7F

CTRL_ENABLE = 1 << 0
CTRL_SRST   = 1 << 1
CTRL_FT_EN  = 1 << 2
CTRL_FM_EN  = 1 << 3
CTRL_ES_EN  = 1 << 4


def counter(name):
    return CNT_BASE + 4 * COUNTERS.index(name)


def version(en_acq, max_m):
    return (1 << 8) | (en_acq << 16) | (max_m << 24)


# -----------------------------------------------------------------------------
# Forced mode
# -----------------------------------------------------------------------------
def fm_mode_word(m_code, rate_code, count):
    return (m_code & 3) | ((rate_code & 3) << 2) | (((count - 1) & 0x7F) << 4)


def fm_mode_fields(word):
    """(m_code, rate_code, count) of an FM_MODE value."""
    return word & 3, (word >> 2) & 3, ((word >> 4) & 0x7F) + 1


def fm_mode_refused(word, max_m):
    return (word >> 2) & 3 == 3 or code.m_of(word & 3) > max_m


def fm_mode_writes(requests, max_m, value=FM_MODE_RESET):
    """Responses to a run of FM_MODE writes, and the value left at the end.

    requests holds (m_code, rate_code, count) of each write. A refused write
    gets SLVERR and leaves the register as it was.
    """
    writes = []
    for m_code, rate_code, count in requests:
        word = fm_mode_word(m_code, rate_code, count)
        refused = fm_mode_refused(word, max_m)
        writes.append((word, SLVERR if refused else OKAY))
        if not refused:
            value = word
    return writes, value


# -----------------------------------------------------------------------------
# Command helpers
# -----------------------------------------------------------------------------
def rd(addr, value, mask=0xFFFFFFFF, resp=OKAY):
    return f"rd {addr:03x} {value & 0xFFFFFFFF:08x} {mask:08x} {resp}"


def rd1(addr, value, mask=0xFFFFFFFF, resp=OKAY):
    return f"rd1 {addr:03x} {value & 0xFFFFFFFF:08x} {mask:08x} {resp}"


def wr(addr, value, resp=OKAY, strobe=None):
    if strobe is None:
        return f"wr {addr:03x} {value & 0xFFFFFFFF:08x} {resp}"
    return f"wrs {addr:03x} {value & 0xFFFFFFFF:08x} {strobe:x} {resp}"


def strobed(old, new, strobe):
    mask = sum(0xFF << (8 * n) for n in range(4) if strobe >> n & 1)
    return (old & ~mask) | (new & mask)


# -----------------------------------------------------------------------------
# Register access test
# -----------------------------------------------------------------------------
class RegisterTest:
    """Commands that check every register's reset value and access type.

    They run straight after i_rst_n, before any event, so every counter reads
    zero. `at` commands place the time-critical accesses on exact cycles of
    the time base, counted from the first cycle after the reset.
    """

    def __init__(self, en_acq, max_m, start=40):
        self.en_acq = en_acq
        self.max_m = max_m
        self.now = start
        self.cmds = []
        self.counted = 0

    def ctrl(self, value):
        """CTRL as read back after writing value."""
        iterations = (value >> 8) & 0xF
        iterations = min(max(iterations, 1), 8)
        kept = value & (CTRL_ENABLE | CTRL_FT_EN | CTRL_FM_EN | CTRL_ES_EN)
        if not self.en_acq:
            kept |= CTRL_FT_EN
        return kept | (iterations << 8)

    def at(self, cycle):
        self.cmds.append(f"at {cycle}")
        self.counted = len(self.cmds)
        self.now = max(self.now, cycle)

    def mark(self, gap=40):
        """Plan a cycle safely past the accesses issued since the last mark."""
        accesses = sum(1 for c in self.cmds[self.counted:] if c.split()[0] in ACCESSES)
        self.now += ACCESS_CYCLES * accesses + gap
        self.counted = len(self.cmds)
        return self.now

    def build(self):
        cmds = self.cmds
        ft_reset = 0 if self.en_acq else CTRL_FT_EN
        ctrl_reset = ft_reset | (8 << 8)

        # first cycle after i_rst_n: a write and a read in the same cycle
        cmds += ["# register test: first cycle after reset",
                 f"rw1 {FT_RATE:03x} 12345678 {FT_RATE:03x} 08000000 ffffffff",
                 rd(FT_RATE, 0x12345678), wr(FT_RATE, 0x08000000)]

        # reset values
        cmds.append("# reset values")
        state = 1 if self.en_acq else 0
        cmds += [rd(ID, ID_VALUE), rd(VERSION, version(self.en_acq, self.max_m)),
                 rd(CTRL, ctrl_reset), rd(ERROR, 0), rd(FT_ARM, 0),
                 rd(FM_MODE, FM_MODE_RESET, FM_MODE_BITS), rd(STATUS, state, STATUS_FIELDS),
                 rd(BURST_NUM, 0), rd(CNT_CLEAR, 0)]
        for addr, (reset, _) in PLAIN_RW.items():
            cmds.append(rd(addr, reset))
        for name in COUNTERS:
            cmds.append(rd(counter(name), 0))
        cmds += [rd(addr, 0) for addr in RESERVED]
        cmds += [rd(addr, 0, resp=SLVERR) for addr in UNMAPPED]
        cmds += [rd(ID | 3, ID_VALUE), rd(VERSION | 1, version(self.en_acq, self.max_m))]

        # time base, exact against the cycle of the read
        cycle = self.mark()
        self.at(cycle)
        cmds.append(rd1(TIMEBASE, cycle))
        cmds.append(wr(TIMEBASE, 0))
        cycle = self.mark()
        self.at(cycle)
        cmds.append(rd1(TIMEBASE, cycle))

        # read-only registers ignore writes
        cmds.append("# read-only registers")
        for addr in (ID, VERSION, STATUS, BURST_NUM):
            cmds.append(wr(addr, 0xFFFFFFFF))
        for name in COUNTERS:
            cmds.append(wr(counter(name), 0xFFFFFFFF))
        cmds += [rd(ID, ID_VALUE), rd(VERSION, version(self.en_acq, self.max_m)),
                 rd(STATUS, state, STATUS_FIELDS), rd(BURST_NUM, 0)]
        for name in COUNTERS:
            cmds.append(rd(counter(name), 0))

        # reserved and unmapped writes
        cmds.append("# reserved and unmapped writes")
        for addr in RESERVED[:3]:
            cmds += [wr(addr, 0xFFFFFFFF), rd(addr, 0)]
        for addr in UNMAPPED[:6]:
            cmds += [wr(addr, 0xFFFFFFFF, SLVERR), rd(addr, 0, resp=SLVERR)]

        # plain read-write registers, with byte strobes
        cmds.append("# read-write registers")
        for addr, (reset, bits) in PLAIN_RW.items():
            cmds += [wr(addr, 0xFFFFFFFF), rd(addr, bits),
                     wr(addr, 0x00000000), rd(addr, 0),
                     wr(addr, 0xA5A5A5A5), rd(addr, 0xA5A5A5A5 & bits)]
            value = 0xA5A5A5A5 & bits
            for step, strobe in enumerate((0x1, 0x2, 0x4, 0x8, 0x5)):
                new = 0x5A5A5A5A if step % 2 == 0 else 0xC3C3C3C3
                value = strobed(value, new, strobe) & bits
                cmds += [wr(addr, new, strobe=strobe), rd(addr, value)]
            cmds += [wr(addr, 0xFFFFFFFF, strobe=0), rd(addr, value)]
            cmds += [wr(addr, reset), rd(addr, reset)]
        cmds += [wr(FT_RATE | 2, 0x01020304), rd(FT_RATE, 0x01020304),
                 wr(FT_RATE, 0x08000000)]

        # CTRL fields, the ITER_MAX limits and FT_EN in the EN_ACQ = 0 build
        cmds.append("# CTRL")
        for value in (0xFFFFFFFD, 0x00000000, 0x00000500, 0x00000900, 0x00000F00, 0x0000001D,
                      0x00000104, 0x00000800):
            cmds += [wr(CTRL, value), rd(CTRL, self.ctrl(value))]
        current = self.ctrl(0x00000800)
        for value, strobe in ((0x0000031D, 0x1), (0x00000300, 0x2), (0xFFFFFFFD, 0xC),
                              (0x00000800, 0x3)):
            current = self.ctrl(strobed(current, value, strobe))
            cmds += [wr(CTRL, value, strobe=strobe), rd(CTRL, current)]

        # soft reset pulse, read on exact cycles, and its restart
        cmds.append("# soft reset pulse")
        start = self.mark()
        self.at(start)
        cmds.append(wr(CTRL, ctrl_reset | CTRL_SRST))
        self.at(start + 8)
        cmds.append(rd1(CTRL, ctrl_reset | CTRL_SRST))
        self.at(start + 12)
        cmds.append(wr(CTRL, ctrl_reset | CTRL_SRST))
        self.at(start + 12 + SRST_CYCLES - 2)
        cmds.append(rd1(STATUS, STATUS_SRST_ACTIVE, STATUS_SRST_ACTIVE))
        self.at(start + 12 + SRST_CYCLES + 1)
        cmds.append(rd1(STATUS, 0, STATUS_SRST_ACTIVE))
        cmds.append(rd(CTRL, ctrl_reset))
        cmds.append(wr(CTRL, ctrl_reset | CTRL_SRST, strobe=0x2))
        cmds.append(rd(STATUS, 0, STATUS_SRST_ACTIVE))

        # forced mode, refused values and the error flag
        cmds.append("# FM_MODE and ERROR")
        value = FM_MODE_RESET
        for new in (0x000007F6, 0x00000000, 0x00000009, 0x00000003, 0x0000000C, 0x0000000F,
                    0x000007F2):
            m_code = new & 3
            rate = (new >> 2) & 3
            if rate == 3 or code.m_of(m_code) > self.max_m:
                cmds += [wr(FM_MODE, new, SLVERR), rd(FM_MODE, value, FM_MODE_BITS),
                         rd(ERROR, 1, 0x3), wr(ERROR, 0), rd(ERROR, 1, 0x3),
                         wr(ERROR, 1), rd(ERROR, 0, 0x3)]
            else:
                value = new & FM_MODE_BITS
                cmds += [wr(FM_MODE, new), rd(FM_MODE, value, FM_MODE_BITS), rd(ERROR, 0, 0x3)]
        for new, strobe in ((0xFFFFFF00, 0x2), (0x0000000D, 0x1), (0x00000004, 0x1)):
            result = strobed(value, new, strobe) & FM_MODE_BITS
            if (result >> 2) & 3 == 3 or code.m_of(result & 3) > self.max_m:
                cmds += [wr(FM_MODE, new, SLVERR, strobe), rd(FM_MODE, value, FM_MODE_BITS),
                         rd(ERROR, 1, 0x3), wr(ERROR, 1), rd(ERROR, 0, 0x3)]
            else:
                value = result
                cmds += [wr(FM_MODE, new, strobe=strobe), rd(FM_MODE, value, FM_MODE_BITS)]
        cmds += [wr(ERROR, 0xFFFFFFFF), rd(ERROR, 0, 0x3),
                 wr(FM_MODE, FM_MODE_RESET), rd(FM_MODE, FM_MODE_RESET, FM_MODE_BITS)]

        # FT_ARM is write-only and acts only with FT_EN set and its byte strobed
        cmds.append("# FT_ARM")
        cmds += [wr(FT_START, 0x80000000), wr(FT_ARM, 1), rd(FT_ARM, 0),
                 rd(STATUS, STATUS_ARM_PENDING if not self.en_acq else 0, STATUS_ARM_PENDING)]
        if self.en_acq:
            cmds += [wr(CTRL, ctrl_reset | CTRL_FT_EN), rd(STATUS, 0, STATUS_STATE)]
        cmds += [wr(FT_ARM, 0xFFFFFFFF, strobe=0xE),
                 rd(STATUS, 0 if self.en_acq else STATUS_ARM_PENDING, STATUS_ARM_PENDING),
                 wr(FT_ARM, 1), rd(FT_ARM, 0),
                 rd(STATUS, STATUS_ARM_PENDING, STATUS_ARM_PENDING | STATUS_STATE)]
        if self.en_acq:
            cmds += [wr(CTRL, ctrl_reset), rd(STATUS, 0, STATUS_ARM_PENDING),
                     wr(CTRL, ctrl_reset | CTRL_FT_EN), wr(FT_ARM, 1),
                     rd(STATUS, STATUS_ARM_PENDING, STATUS_ARM_PENDING)]
        start = self.mark()
        self.at(start)
        cmds += [wr(CTRL, ctrl_reset | CTRL_FT_EN | CTRL_SRST)]
        self.at(start + 2 + SRST_CYCLES)
        cmds += [rd1(STATUS, 0, STATUS_ARM_PENDING | STATUS_SRST_ACTIVE),
                 wr(CTRL, ctrl_reset), wr(FT_START, 0), rd(FT_START, 0)]

        # CNT_CLEAR is write-only
        cmds += ["# CNT_CLEAR", wr(CNT_CLEAR, 1), rd(CNT_CLEAR, 0), rd(counter("EVENTS"), 0)]
        return cmds, self.mark(100)


def register_commands(scenario):
    """Register test placed at the start of a scenario, with its end cycle."""
    test = RegisterTest(scenario.en_acq, scenario.max_m)
    return test.build()


def clear_commands(values):
    """CNT_CLEAR without its strobe, then with it, after the final counter reads."""
    name = next((n for n in COUNTERS if values.get(n)), None)
    cmds = ["# counter clear"]
    if name is not None:
        cmds += [wr(CNT_CLEAR, 1, strobe=0xE), rd(counter(name), values[name])]
    cmds.append(wr(CNT_CLEAR, 1))
    for name in COUNTERS:
        cmds.append(rd(counter(name), 0))
    return cmds


# -----------------------------------------------------------------------------
# Counters
# -----------------------------------------------------------------------------
def counter_values(scenario, epoch, stats):
    """Expected counter values at the end of an epoch.

    DEC_BUSY is left out, because only a range of it is known (busy_bounds).
    The header counters count headers as decoded, so they are left out where
    a burst runs in forced mode.
    """
    out = stats["records"]
    values = {}

    cycles = np.asarray(stats["event_cycles"])
    bad = stats.get("bad_windows")
    bad = np.zeros(cycles.size, dtype=bool) if bad is None else np.asarray(bad, dtype=bool)
    quiet = np.ones(cycles.size, dtype=bool)
    # events in the 16 cycles of a pulse are neither counted nor assigned
    for reset in scenario.soft_resets(epoch):
        first = reset["cycle"]
        quiet &= (cycles < first) | (cycles >= first + SRST_CYCLES)
    values["EVENTS"] = int(np.count_nonzero(quiet))
    values["WIN_ERRORS"] = int(np.count_nonzero(quiet & bad))

    values["BURSTS"] = stats["bursts"]
    values["SYNCS"] = stats.get("syncs", 0)
    values["SYNC_MISSES"] = stats.get("misses", 0)
    headers = stats["headers"]
    forced = any(scenario.forced_mode_of(spec) is not None for spec in stats["specs"])
    if not forced:
        values["HDR_CORRECTED"] = sum(1 for head in headers.values()
                                      if head.ok and head.outcome == code.HDR_CORRECTED)
    values["HDR_FAILED"] = stats["hdr_failed"]
    values["CW_ACCEPTED"] = stats["accepted"]
    words = [r for r in out if r.rec_type == records.REC_CODEWORD]
    values["CW_DECODED"] = len(words)
    values["CRC_PASSED"] = sum(1 for r in words if r.crc_ok)
    values["CRC_FAILED"] = sum(1 for r in words if not r.crc_ok)
    values["ITERATIONS"] = sum(r.iterations for r in words)
    values["CW_DROPPED"] = stats["dropped"]
    values["BURSTS_DROPPED"] = sum(1 for r in out if r.rec_type == records.REC_DROPPED
                                   and r.cw_num == 0)
    values["TRUNCATED"] = stats["truncated"]
    values["REC_OVERFLOW"] = stats.get("overflow", 0)
    values["CW_DISCARDED"] = scenario.discarded.get(epoch, 0)
    return values


def counter_commands(scenario, epoch, stats, checked):
    """Reads of every counter that the scenario does not check already."""
    values = counter_values(scenario, epoch, stats)
    cmds = ["# every counter"]
    for name, value in values.items():
        if name not in checked:
            cmds.append(rd(counter(name), value))
    cmds.append(rd(ERROR, 0x2 if values["REC_OVERFLOW"] else 0, 0x2))
    decoded = values["CW_DECODED"]
    low, high = (1 if decoded else 0), BUSY_UNBOUNDED
    if scenario.case.get("busy_bounds"):
        low, high = busy_bounds(scenario, stats["records"])
    cmds.append(f"rdr {counter('DEC_BUSY'):03x} {low} {high}")
    # burst numbers count decoded headers, not starts
    cmds.append(rd(BURST_NUM, max(len(stats["headers"]) - 1, 0) + scenario.case.get(
        "first_burst_num", 0), 0xFFFF))
    return cmds, values


# -----------------------------------------------------------------------------
# Decoder busy cycles
# -----------------------------------------------------------------------------
#                   M = 16   32   64   128
INNER_WINDOWS    = (9,      7,   6,   5)
#                   1/3  1/2  2/3
OUTER_WINDOWS    = (11,  17,  22)
WINDOW_STEPS     = 32
LATENCY_M16      = 10500
BUSY_UNBOUNDED   = 0x7FFFFFFF


def iteration_cycles(m_code, rate_code):
    """Window slots of one inner and one outer phase, at their step times."""
    inner = (INNER_WINDOWS[m_code] + 1) * WINDOW_STEPS * code.m_of(m_code) // 16
    outer = (OUTER_WINDOWS[rate_code] + 1) * WINDOW_STEPS
    return inner + outer


def busy_bounds(scenario, out):
    """Range of CNT_DEC_BUSY after the records of an epoch.

    The phase lengths give the lower bound, which leaves out the pipeline
    and drain cycles that the specification does not fix. The sequencer
    holds one codeword at a time, from after its last slot until its final
    CRC pass starts, which is before its last output beat. So at M=16 with
    the output always ready, every hold is within the 10,500-cycle latency
    bound, and that sum is the upper bound. Elsewhere no upper bound is
    given.
    """
    words = [r for r in out if r.rec_type == records.REC_CODEWORD]
    low = sum(r.iterations * iteration_cycles(r.m_code, r.rate_code) for r in words)
    stalls = ("ready", "hold", "hold_after_beats", "soft_reset", "hard_reset")
    steady = scenario.ready == 1000 and not scenario.holds and \
        not any(a.get("op") in stalls for a in scenario.actions) and \
        all(r.m_code == 0 for r in words)
    high = LATENCY_M16 * len(words) if steady else BUSY_UNBOUNDED
    return low, high


# -----------------------------------------------------------------------------
# Event record overflow
# -----------------------------------------------------------------------------
EVENT_ROOM = 8


def event_overflow(window, order, events):
    """Event records lost to a full queue while the output is held.

    window is (first, last) cycle of a hold that keeps a codeword record in
    flight on the port, with no event record queued when it begins. Event
    records whose events fall inside it fill the 8 event entries in queue
    order, and later ones are lost. Returns the surviving order, the keys
    that carry the overflow flag, and the number lost.
    """
    if not window:
        return order, set(), 0
    cycles = {key: cycle for cycle, key in events}
    first, last = window
    queued = 0
    lost = 0
    pending = False
    kept = []
    flagged = set()
    for key in order:
        inside = key in cycles and first <= cycles[key] <= last
        if key[0] != "cw" and inside:
            if queued >= EVENT_ROOM:
                lost += 1
                pending = True
                continue
            queued += 1
        if pending:
            flagged.add(key)
            pending = False
        kept.append(key)
    return kept, flagged, lost


def first_cycle_commands():
    """A write and a read of one register in the first cycle after i_rst_n."""
    return ["# first cycle after reset",
            f"rw1 {FT_RATE:03x} 12345678 {FT_RATE:03x} 08000000 ffffffff",
            rd(FT_RATE, 0x12345678), rd1(ID, ID_VALUE), wr(FT_RATE, 0x08000000)]
