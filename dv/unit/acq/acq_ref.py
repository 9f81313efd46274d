# =============================================================================
# acq_ref.py : fold, peak search and sync reference of the acquisition chapter
# =============================================================================

from dataclasses import dataclass

import numpy as np

# -----------------------------------------------------------------------------
# Chapter constants
# -----------------------------------------------------------------------------
ONE_SLOT      = 1 << 24
SYM_NCO       = 20 * ONE_SLOT
BIN_SHIFT     = 22
TICK_STEP     = 1 << 20
HALF_TICK     = 1 << 19
HYPS          = 9
BINS          = 80
BIN_MAX       = 1023
FOLD_WINDOWS  = 320
EPOCH_WINDOWS = 416
NOMINAL_RATE  = 0x0800_0000
HYP_DELTA     = (-6711, -5033, -3355, -1678, 0, 1678, 3355, 5033, 6711)
RATES         = tuple(NOMINAL_RATE + d for d in HYP_DELTA)
SEARCH_ORDER  = list(range(2, BINS)) + [0, 1]
BG_SHARE      = 57
MARKER_BG     = 7
SYNC_BG_FLOOR = 8
SYNC_TABLE    = (10, 15, 9, 3, 6, 2, 5, 9, 14, 15, 15, 12, 5, 4, 7, 13,
                 11, 7, 14, 3, 11, 7, 12, 13, 4, 10, 5, 14, 15, 3, 9, 3)
CORR_SYMS     = 31
EVAL_SLOT     = 10
FRAME_SLOT    = 14
COUNT_MAX     = 15
WATCH_TOTAL   = 16
WATCH_FIRST   = 4
WATCH_SECOND  = 2


@dataclass
class Settings:
    det_min:     int = 32
    det_bg_mul:  int = 16
    sync_floor:  int = 116
    sync_bg_mul: int = 14
    sync_window: int = 400


@dataclass
class Search:
    end_window: int
    detect:     bool
    hyp:        int
    bin:        int
    peak:       int
    background: int
    share:      int
    signal:     int
    total:      int
    added:      int
    burst:      int
    threshold:  int
    search:     bool
    watch:      bool
    burst_mul:  int


@dataclass
class Preset:
    window:       int
    rate:         int
    phase:        int
    hyp:          int
    bin:          int
    threshold:    int
    fold_start:   int
    burst_signal: int
    new:          bool


# -----------------------------------------------------------------------------
# Events by window
# -----------------------------------------------------------------------------
class Events:
    def __init__(self, windows, ticks):
        order = np.argsort(windows, kind="stable")
        self.windows = np.asarray(windows, dtype=np.int64)[order]
        self.ticks = np.asarray(ticks, dtype=np.int64)[order]

    def span(self, first, last):
        """Events of windows first .. last - 1."""
        lo = np.searchsorted(self.windows, first, side="left")
        hi = np.searchsorted(self.windows, last, side="left")
        return self.windows[lo:hi], self.ticks[lo:hi]


# -----------------------------------------------------------------------------
# Fold
# -----------------------------------------------------------------------------
def hyp_phase(hyp, fold_start, window):
    """NCO position of a hypothesis at tick 0 of a window."""
    return ((window - fold_start) * RATES[hyp]) % SYM_NCO


def fold_counts(events, fold_start, first, last):
    """Unsaturated bin counts of windows first .. last - 1."""
    windows, ticks = events.span(first, last)
    counts = np.zeros((HYPS, BINS), dtype=np.int64)
    for h in range(HYPS):
        phi = ((windows - fold_start) * RATES[h]) % SYM_NCO
        pos = phi + ticks * TICK_STEP + HALF_TICK
        pos = np.where(pos >= SYM_NCO, pos - SYM_NCO, pos)
        counts[h] = np.bincount(pos >> BIN_SHIFT, minlength=BINS)[:BINS]
    return counts


def peak_search(bins, settings, end_window=0, base_signal=None, burst_signal=None, burst_mul=0):
    """Peak, background, signal, decision and sync threshold of one fold.

    base_signal is S1 at the end of a second epoch and None at the end of a
    first. With burst_signal given (G), the watch condition applies as well,
    with burst_mul the factor of S against G.
    """
    bins = np.minimum(bins, BIN_MAX)
    roll = [np.roll(bins, -k, axis=1) for k in range(-2, 6)]
    sum4 = roll[2] + roll[3] + roll[4] + roll[5]
    sum8 = sum(roll)
    total = bins.sum(axis=1)
    best = None
    for h in range(HYPS):
        row = sum4[h][SEARCH_ORDER]
        b = SEARCH_ORDER[int(np.argmax(row))]
        if best is None or sum4[h][b] > sum4[best[0]][best[1]]:
            best = (h, b)
    h, b = best
    peak = int(sum4[h][b])
    background = int(total[h] - sum8[h][b])
    share = (BG_SHARE * background) >> 10
    signal = max(peak - share, 0)
    fold_total = int(total[h])
    search = signal >= settings.det_min and 16 * signal >= settings.det_bg_mul * share
    watch = True
    if burst_signal is not None:
        watch = WATCH_TOTAL * signal >= fold_total and burst_mul * signal >= burst_signal
    added = max(signal - (base_signal or 0), 0)
    detect = search and watch
    if base_signal is not None:
        detect = detect and added >= settings.det_min
    burst = max(added, base_signal or 0)
    threshold = max((burst * settings.sync_floor + background * MARKER_BG) >> 10,
                    ((background * settings.sync_bg_mul) >> 10) + SYNC_BG_FLOOR)
    return Search(end_window, detect, h, b, peak, background, share, signal,
                  fold_total, added, burst, min(threshold, 1023), search, watch,
                  burst_mul if burst_signal is not None else 0)


def run_fold(events, fold_start, limit, settings, log=None, payload_end=None, burst_signal=0):
    """Epochs from a fold start until a preset or the window limit.

    payload_end is given for the watch fold, which starts on the Payload
    field, as the first cycle from its start in which the field reads None.
    The watch and its restarts are judged with the watch condition against
    the burst signal G. The None restarts the fold cleared as the search in
    the next window.
    """
    epoch = fold_start
    bins = np.zeros((HYPS, BINS), dtype=np.int64)
    second = False
    base = 0
    watch = payload_end is not None
    while True:
        nxt = epoch + EPOCH_WINDOWS

        # burst ended while the watch runs
        if watch and payload_end < nxt:
            watch = False
            second = False
            bins[:] = 0
            fold_start = epoch = payload_end + 1
            continue
        if nxt > limit:
            return None

        bins = bins + fold_counts(events, fold_start, epoch, epoch + FOLD_WINDOWS)
        bins = np.minimum(bins, BIN_MAX)
        result = peak_search(bins, settings, epoch + FOLD_WINDOWS, base if second else None,
                             burst_signal if watch else None,
                             WATCH_SECOND if second else WATCH_FIRST)
        if log is not None:
            log.append(result)
        if result.detect and second:
            phase = (hyp_phase(result.hyp, fold_start, nxt) - (result.bin << BIN_SHIFT)) % SYM_NCO
            return Preset(nxt, RATES[result.hyp], phase, result.hyp, result.bin,
                          result.threshold, fold_start, result.burst, watch)
        if result.detect:
            second = True
            base = result.signal
        else:
            second = False
            bins[:] = 0
            fold_start = nxt
        epoch = nxt


# -----------------------------------------------------------------------------
# Sync on an open-loop NCO
# -----------------------------------------------------------------------------
def sync_counts(events, preset, settings, limit):
    """Data slot counts of the Sync symbols on the preset NCO, saturated."""
    t0 = preset.window
    syms = settings.sync_window + 2
    last = min(limit, t0 + (syms + 2) * 20 * ONE_SLOT // preset.rate + 4)
    windows, ticks = events.span(t0, last)
    start = preset.phase + (windows - t0) * preset.rate
    pos = start + ticks * TICK_STEP + HALF_TICK
    sym = pos // SYM_NCO - 1
    slot = (pos % SYM_NCO) >> 24
    keep = (sym >= 0) & (sym < syms) & (slot < 16)
    counts = np.zeros((syms, 16), dtype=np.int64)
    np.add.at(counts, (sym[keep], slot[keep]), 1)
    return np.minimum(counts, COUNT_MAX)


def marker_match(counts, s):
    """D(s), the match of marker symbols 0 to 30 ending at Sync symbol s."""
    match = 0
    for i in range(CORR_SYMS):
        k = s - 30 + i
        if k >= 0:
            match += counts[k][SYNC_TABLE[i]]
    return int(match)


def sync_open_loop(events, preset, settings, limit):
    """Sync search with the preset NCO and no loop correction.

    Returns ('frame', window of the frame pulse, Sync symbol found) or
    ('miss', window, symbols) or None when the limit comes first.
    """
    counts = sync_counts(events, preset, settings, limit)
    for s in range(settings.sync_window):
        if marker_match(counts, s) >= preset.threshold:
            target = (s + 1) * SYM_NCO + FRAME_SLOT * ONE_SLOT
            offset = target - preset.phase
            u = preset.window + -(-offset // preset.rate)
            return ("frame", u + 2, s)
    return ("miss", None, settings.sync_window)
