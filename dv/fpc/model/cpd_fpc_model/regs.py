# ==============================================================================
# regs.py : register map, loop sets, status bits and counters
# ==============================================================================

from .arith import signed

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
ID          = 0x000
VERSION     = 0x004
CTRL        = 0x008
MODE        = 0x00C
STATUS      = 0x010
IRQ_MASK    = 0x014
OPEN_X      = 0x018
OPEN_Y      = 0x01C
LAST_ERR    = 0x020
LAST_SIGMA  = 0x024
LAST_DRIVE  = 0x028
CNT_BASE    = 0x040
STAT_MSX    = 0x070
STAT_MSY    = 0x074
STAT_SEQ    = 0x078

SPU         = 0x100
TICK_TO     = 0x104
DARK_A      = 0x108
SIG_MIN     = 0x118
ACQ_THR     = 0x11C
SETPOINT    = 0x120
MAT00       = 0x124
MAT01       = 0x128
MAT10       = 0x12C
MAT11       = 0x130
INT_DB      = 0x134
OUT_CFG     = 0x138
LIMIT_X     = 0x13C
LIMIT_Y     = 0x140
SLEW        = 0x144
PARK        = 0x148
SCAN_CTR    = 0x14C
SCAN_CFG    = 0x150
DWELL_ACQ   = 0x154
LOS_HOLD    = 0x158
SECT_X      = 0x15C
SECT_Y      = 0x160
COEF_BASE   = 0x200

ID_VALUE      = 0x46504331
VERSION_VALUE = 0x00010000
OKAY          = 0
SLVERR        = 2

CTRL_COMMIT  = 1 << 0
CTRL_SRST    = 1 << 1
CTRL_CNT_CLR = 1 << 2

STATUS_BITS = ("ACQ", "LOS", "SCAN_FAIL", "OVERRUN", "TLM_DROP", "LIMIT", "COMMIT_DONE",
               "COMMIT_REFUSED")
(ST_ACQ, ST_LOS, ST_SCAN_FAIL, ST_OVERRUN, ST_TLM_DROP, ST_LIMIT, ST_COMMIT_DONE,
 ST_COMMIT_REFUSED) = range(8)
ST_COMMIT_PENDING = 16
ST_SRST_BUSY      = 17

COUNTERS = ("TICK", "DARK", "TIMEOUT", "OVERRUN", "TLM_DROP", "LIMIT", "ACQ", "LOS",
            "SCAN_FAIL")
(CN_TICK, CN_DARK, CN_TIMEOUT, CN_OVERRUN, CN_TLM_DROP, CN_LIMIT, CN_ACQ, CN_LOS,
 CN_SCAN_FAIL) = range(9)
COUNTER_MAX = (1 << 32) - 1

MODE_IDLE, MODE_OPEN, MODE_SCAN, MODE_TRACK, MODE_HOLD = range(5)

# Loop set words: address, field mask, reset value, floor
LOOP_WORDS = {
    SPU:          (0x00000FFF, 0x00000000, 0),
    TICK_TO:      (0x00FFFFFF, 0x00010000, 128),
    DARK_A:       (0x0FFFFFFF, 0x00000000, 0),
    DARK_A + 4:   (0x0FFFFFFF, 0x00000000, 0),
    DARK_A + 8:   (0x0FFFFFFF, 0x00000000, 0),
    DARK_A + 12:  (0x0FFFFFFF, 0x00000000, 0),
    SIG_MIN:      (0x3FFFFFFF, 0x00000010, 16),
    ACQ_THR:      (0x3FFFFFFF, 0x00000100, 0),
    SETPOINT:     (0xFFFFFFFF, 0x00000000, 0),
    MAT00:        (0x00FFFFFF, 0x00000000, 0),
    MAT00 + 4:    (0x00FFFFFF, 0x00000000, 0),
    MAT00 + 8:    (0x00FFFFFF, 0x00000000, 0),
    MAT00 + 12:   (0x00FFFFFF, 0x00000000, 0),
    INT_DB:       (0x0000FFFF, 0x00000000, 0),
    OUT_CFG:      (0x1F1FFF01, 0x00000000, 0),
    LIMIT_X:      (0xFFFFFFFF, 0x7FFF8000, 0),
    LIMIT_Y:      (0xFFFFFFFF, 0x7FFF8000, 0),
    SLEW:         (0x0000FFFF, 0x0000FFFF, 0),
    PARK:         (0xFFFFFFFF, 0x00000000, 0),
    SCAN_CTR:     (0xFFFFFFFF, 0x00000000, 0),
    SCAN_CFG:     (0x033FFFFF, 0x00000000, 0),
    DWELL_ACQ:    (0x00FFFFFF, 0x00010001, 0),
    LOS_HOLD:     (0xFFFFFFFF, 0x00000001, 0),
    SECT_X:       (0x1F1F1F1F, 0x08080808, 0),
    SECT_Y:       (0x1F1F1F1F, 0x08080808, 0),
}
for _axis in range(2):
    for _section in range(4):
        for _coef in range(5):
            LOOP_WORDS[COEF_BASE + 0x80 * _axis + 0x20 * _section + 4 * _coef] = (0x00FFFFFF, 0, 0)

COUNTER_ADDRESSES = tuple(CNT_BASE + 4 * index for index in range(len(COUNTERS)))

# Registers the testbench reads at the end of a run, in its order
END_READS = ((ID, VERSION, MODE, STATUS, IRQ_MASK, OPEN_X, OPEN_Y, LAST_ERR, LAST_SIGMA,
              LAST_DRIVE) + COUNTER_ADDRESSES + (STAT_MSX, STAT_MSY, STAT_SEQ)
             + tuple(sorted(LOOP_WORDS)))


def byte_mask(strobe):
    return sum(0xFF << (8 * index) for index in range(4) if strobe >> index & 1)


def merge(old, data, strobe):
    mask = byte_mask(strobe)
    return (old & ~mask | data & mask) & 0xFFFFFFFF


def reset_words():
    return {address: reset for address, (_, reset, _) in LOOP_WORDS.items()}


def write_loop_word(words, address, data, strobe):
    mask, _, floor = LOOP_WORDS[address]
    value = merge(words[address], data, strobe) & mask
    words[address] = max(value, floor)


# -----------------------------------------------------------------------------
# Decoded loop set
# -----------------------------------------------------------------------------
class LoopSet:
    """The fields of one loop set, decoded from its register words."""

    def __init__(self, words):
        self.words = dict(words)
        self.spu = words[SPU]
        self.samples = self.spu + 1
        self.tick_to = words[TICK_TO]
        self.dark = tuple(words[DARK_A + 4 * index] for index in range(4))
        self.sig_min = words[SIG_MIN]
        self.acq_thr = words[ACQ_THR]
        self.setpoint = (signed(words[SETPOINT], 16), signed(words[SETPOINT] >> 16, 16))
        self.matrix = tuple(signed(words[MAT00 + 4 * index], 24) for index in range(4))
        self.int_db = words[INT_DB]

        out_cfg = words[OUT_CFG]
        self.dac_offset = out_cfg & 1
        self.off_k = out_cfg >> 8 & 0xF
        self.off_dec = out_cfg >> 12 & 0xF
        self.tlm_dec = out_cfg >> 16 & 0xF
        self.tlm_en = out_cfg >> 20 & 1
        self.stat_w = min(out_cfg >> 24 & 0x1F, 16)

        limits = (words[LIMIT_X], words[LIMIT_Y])
        self.lo = tuple(signed(limit, 16) for limit in limits)
        self.hi = tuple(signed(limit >> 16, 16) for limit in limits)
        self.slew = words[SLEW]
        self.park = (signed(words[PARK], 16), signed(words[PARK] >> 16, 16))

        self.scan_center = (signed(words[SCAN_CTR], 16), signed(words[SCAN_CTR] >> 16, 16))
        scan_cfg = words[SCAN_CFG]
        self.scan_step = scan_cfg & 0xFFFF
        self.scan_rings = scan_cfg >> 16 & 0x3F
        self.scan_restart = scan_cfg >> 24 & 1
        self.hold_to_scan = scan_cfg >> 25 & 1
        self.scan_dwell = words[DWELL_ACQ] & 0xFFFF
        self.acq_n = words[DWELL_ACQ] >> 16 & 0xFF
        self.los_n = words[LOS_HOLD] & 0xFFFF
        self.hold_max = words[LOS_HOLD] >> 16

        self.sections = []
        for axis, address in enumerate((SECT_X, SECT_Y)):
            axis_sections = []
            for index in range(4):
                field = words[address] >> (8 * index)
                coefs = tuple(signed(words[COEF_BASE + 0x80 * axis + 0x20 * index + 4 * coef], 24)
                              for coef in range(5))
                axis_sections.append((field & 7, field >> 3 & 1, field >> 4 & 1, coefs))
            self.sections.append(tuple(axis_sections))


# -----------------------------------------------------------------------------
# Status bits and counters
# -----------------------------------------------------------------------------
class EventLog:
    """Sets of a status bit or counts of a counter, and their clears.

    An event is given as the window of cycles from which its effect may be
    read, because the specification fixes that cycle for some events only.
    A clear is the first cycle that reads the cleared value, and an event
    whose effect lands on that very cycle survives a status clear but is
    lost to a counter clear.
    """

    def __init__(self):
        self.events = []
        self.clears = []

    def event(self, first, last):
        self.events.append((first, last))

    def clear(self, cycle):
        self.clears.append(cycle)

    def hard_reset(self, cycle):
        kept = []
        for first, last in self.events:
            if first < cycle:
                kept.append((first, min(last, cycle - 1)))
        self.events = kept
        self.clears.append(cycle)

    # Level over time, for the interrupt
    def level_segments(self):
        """Breakpoints [(cycle, can_be_zero, can_be_one)] of the bit."""
        points = []
        for first, last in self.events:
            points.append((first, 0, first, last))
            points.append((last, 1, first, last))
            points.append((last + 1, 2, first, last))
        for cycle in self.clears:
            points.append((cycle, 3, cycle, cycle))
        points.sort()
        active = 0
        last_clear = -1
        max_hi_done = -2
        max_lo_done = -2
        segments = []
        index = 0
        while index < len(points):
            cycle = points[index][0]
            while index < len(points) and points[index][0] == cycle:
                _, kind, first, last = points[index]
                if kind == 0:
                    active += 1
                elif kind == 1:
                    max_lo_done = max(max_lo_done, first)
                elif kind == 2:
                    active -= 1
                    max_hi_done = max(max_hi_done, last)
                else:
                    last_clear = max(last_clear, cycle)
                index += 1
            can_one = active > 0 or max_hi_done >= last_clear
            can_zero = not max_lo_done >= last_clear
            segments.append((cycle, can_zero, can_one))
        return segments

    # Count at the end of a run
    def count_range(self):
        last_clear = max(self.clears, default=-1)
        sure = maybe = 0
        for first, last in self.events:
            if first > last_clear:
                sure += 1
            elif last > last_clear:
                maybe += 1
        return min(sure, COUNTER_MAX), min(sure + maybe, COUNTER_MAX)
