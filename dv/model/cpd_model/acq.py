# =============================================================================
# acq.py : preamble fold, sync search and the live receive path
# =============================================================================

import copy
import hashlib
from dataclasses import dataclass, field

import numpy as np

from . import code
from . import photon
from . import records
from . import regs
from . import rx
from . import top

# -----------------------------------------------------------------------------
# Fold
# -----------------------------------------------------------------------------
HYPOTHESES    = 9
BINS          = 80
BIN_SHIFT     = 22
BIN_MAX       = 1023
FOLD_WINDOWS  = 320
EPOCH_WINDOWS = 416
SYMBOL_NCO    = rx.FRAME_SLOTS * rx.ONE_SLOT
RATE_DELTAS   = (-6711, -5033, -3355, -1678, 0, 1678, 3355, 5033, 6711)
HYP_RATES     = tuple(rx.NOMINAL_RATE + delta for delta in RATE_DELTAS)
SEARCH_ORDER  = np.array(list(range(2, BINS)) + [0, 1])
BG_SHARE      = 57
MARKER_BG     = 7
SYNC_BG_FLOOR = 8
THRESHOLD_MAX = 1023
WATCH_FIRST   = 4
WATCH_SECOND  = 2

# -----------------------------------------------------------------------------
# Sync
# -----------------------------------------------------------------------------
MARKER_USED   = 31
EVAL_SLOT     = 10
FRAME_SLOT    = 14
PULSE_DELAY   = 2

# -----------------------------------------------------------------------------
# Top-level timing
# -----------------------------------------------------------------------------
REG_ACQ_DETECT = 0x040
REG_ACQ_SYNC   = 0x044
ENABLE_CYCLE   = 100
STATE_SEARCH   = 1
STATE_SYNC     = 5
STATE_MARGIN   = 150
FRAME_LOW      = 9.25
FRAME_HIGH     = 19.75
RUN_ON         = 6000
SETTLE         = 200

# A CTRL write of ENABLE with SOFT_RESET, accepted in cycle X, holds cpd_acq
# in reset for cycles X+1 to X+16, so the fold starts in window X+18. The
# soft reset fixes the fold start, which the path from CTRL.ENABLE alone
# leaves open at the ports.
FOLD_AFTER_WRITE = 1 + top.SRST_CYCLES + 1

# cpd_track hands the descriptor of window w to cpd_acq in cycle w+1, with
# the events of that window. A fold that starts on a field or on the
# running flag therefore starts two windows after the first window that
# shows it.
DESCRIPTOR_DELAY = 1

# A frame that ends before its payload (a sync miss, a header error, a loss of
# signal in Sync) restarts the fold once the field of cpd_track reads None,
# an open number of cycles after the end. The model restarts it in the window
# after the frame ends, and a case can ask for the same records from later
# restarts (restart_spread).
RESTART_DELAY = 0


@dataclass
class Settings:
    det_min:     int = 32
    det_bg_mul:  int = 16
    sync_floor:  int = 116
    sync_bg_mul: int = 14
    sync_window: int = 400

    def detect_word(self):
        return (self.det_min & 0xFFF) | ((self.det_bg_mul & 0xFF) << 16)

    def sync_word(self):
        return (self.sync_floor & 0xFF) | ((self.sync_bg_mul & 0xFF) << 8) | \
            ((self.sync_window & 0x3FF) << 16)


@dataclass
class Search:
    hyp:        int
    bin:        int
    peak:       int
    eight:      int
    background: int
    share:      int
    signal:     int
    total:      int


@dataclass
class Preset:
    window:       int
    rate:         int
    phase:        int
    hyp:          int
    bin:          int
    signal:       int
    first_signal: int
    background:   int
    threshold:    int
    fold_start:   int
    new:          bool = False

    @property
    def burst_signal(self):
        """G, the larger of the two epochs' signals."""
        return max(self.signal - self.first_signal, self.first_signal)


def watch_detects(search, settings, second, burst_signal):
    """Detection rule at the end of an epoch while the watch runs."""
    factor = WATCH_SECOND if second else WATCH_FIRST
    return search_detects(search, settings) and 16 * search.signal >= search.total and \
        factor * search.signal >= burst_signal


def search_detects(search, settings):
    return search.signal >= settings.det_min and \
        16 * search.signal >= settings.det_bg_mul * search.share


def peak_search(bins):
    """Largest one-slot sum over hypotheses and bins, with its background."""
    bins = np.minimum(bins, BIN_MAX)
    shifted = {k: np.roll(bins, -k, axis=1) for k in range(-2, 6)}
    one_slot = shifted[0] + shifted[1] + shifted[2] + shifted[3]
    eight = sum(shifted.values())
    total = bins.sum(axis=1)

    # ties go to the lowest h, then to the first b in search order
    ordered = one_slot[:, SEARCH_ORDER]
    flat = int(np.argmax(ordered))
    hyp, position = divmod(flat, BINS)
    best = int(SEARCH_ORDER[position])

    peak = int(one_slot[hyp, best])
    background = int(total[hyp] - eight[hyp, best])
    share = (BG_SHARE * background) >> 10
    signal = max(peak - share, 0)
    return Search(hyp, best, peak, int(eight[hyp, best]), background, share, signal,
                  int(total[hyp]))


class Fold:
    """Epoch fold of the accepted events over the rate hypotheses."""

    def __init__(self, cycles, ticks):
        self.cycles = np.asarray(cycles, dtype=np.int64)
        self.ticks = np.asarray(ticks, dtype=np.int64)
        self.log = []

    def counts(self, fold_start, first, last):
        begin = np.searchsorted(self.cycles, first, side="left")
        end = np.searchsorted(self.cycles, last, side="left")
        windows = self.cycles[begin:end]
        ticks = self.ticks[begin:end]
        bins = np.zeros((HYPOTHESES, BINS), dtype=np.int64)
        for hyp, rate in enumerate(HYP_RATES):
            phase = ((windows - fold_start) * rate) % SYMBOL_NCO
            position = phase + ticks * rx.TICK_STEP + rx.TICK_CENTRE
            position = np.where(position >= SYMBOL_NCO, position - SYMBOL_NCO, position)
            bins[hyp] = np.bincount(position >> BIN_SHIFT, minlength=BINS)
        return bins

    def run(self, fold_start, limit, settings, watch_end=None, burst_signal=0):
        """Preset of the first fold from fold_start that detects, or None.

        watch_end is the first cycle in which the field reads None after the
        watch fold starts, or None for a plain search. The watch and its
        restarts are judged against burst_signal, the G of the preset that
        started the watched burst, until watch_end restarts the fold cleared
        as the search in the next window.
        """
        epoch = fold_start
        bins = np.zeros((HYPOTHESES, BINS), dtype=np.int64)
        first = None
        watch = watch_end is not None
        while True:
            following = epoch + EPOCH_WINDOWS

            # burst ended while the watch runs
            if watch and watch_end < following:
                watch = False
                first = None
                bins[:] = 0
                fold_start = epoch = watch_end + 1
                continue
            if following > limit:
                return None

            bins = np.minimum(bins + self.counts(fold_start, epoch, epoch + FOLD_WINDOWS),
                              BIN_MAX)
            search = peak_search(bins)
            if watch:
                detect = watch_detects(search, settings, first is not None, burst_signal)
            else:
                detect = search_detects(search, settings)
            added = 0
            if first is not None:
                added = max(search.signal - first.signal, 0)
                detect = detect and added >= settings.det_min
            self.log.append((fold_start, epoch, first is not None, detect, search))

            if detect and first is not None:
                rate = HYP_RATES[search.hyp]
                phase = ((following - fold_start) * rate) % SYMBOL_NCO
                phase = (phase - (search.bin << BIN_SHIFT)) % SYMBOL_NCO
                burst = max(added, first.signal)
                threshold = max((burst * settings.sync_floor + search.background * MARKER_BG) >> 10,
                                ((search.background * settings.sync_bg_mul) >> 10) +
                                SYNC_BG_FLOOR)
                return Preset(following, rate, phase, search.hyp, search.bin, search.signal,
                              first.signal, search.background,
                              min(threshold, THRESHOLD_MAX), fold_start, watch)
            if detect:
                first = search
            else:
                first = None
                bins[:] = 0
                fold_start = following
            epoch = following


# -----------------------------------------------------------------------------
# Sync search on the tracking NCO
# -----------------------------------------------------------------------------
class SyncSearch:
    """Marker correlation, frame pulse and sync miss, called once a window."""

    def __init__(self, preset, settings):
        self.threshold = preset.threshold
        self.symbol_limit = settings.sync_window
        self.symbols = {}
        self.evaluated = -1
        self.found = None
        self.frame_at = None
        self.miss_at = None
        self.matches = []

    def window(self, cycle, current, phi):
        if current.field == rx.FIELD_SYNC:
            self.symbols[current.index] = current
        if self.frame_at is not None:
            return "frame" if cycle == self.frame_at else None
        if self.miss_at is not None:
            return "miss" if cycle == self.miss_at else None
        if self.found is not None:
            if current.index > self.found or phi >= FRAME_SLOT * rx.ONE_SLOT:
                self.frame_at = cycle + PULSE_DELAY
            return None
        if current.field != rx.FIELD_SYNC or current.index <= self.evaluated:
            return None
        if phi < EVAL_SLOT * rx.ONE_SLOT or current.index >= self.symbol_limit:
            return None

        # marker symbols 0 to 30 ending at this symbol
        last = current.index
        self.evaluated = last
        match = 0
        for position in range(MARKER_USED):
            number = last - (MARKER_USED - 1) + position
            if number >= 0:
                match += int(self.symbols[number].counts[code.SYNC_TABLE[position]])
        self.matches.append(match)
        if match >= self.threshold:
            self.found = last
            if phi >= FRAME_SLOT * rx.ONE_SLOT:
                self.frame_at = cycle + PULSE_DELAY
        elif last == self.symbol_limit - 1:
            self.miss_at = cycle + PULSE_DELAY
        return None


# -----------------------------------------------------------------------------
# Live receive path
# -----------------------------------------------------------------------------
class _Replay:
    """Controller for a frame run again to cut it, with its mode known."""

    def __init__(self, controller, mode):
        self.controller = controller
        self.mode = mode

    def header_done(self, frame):
        return self.mode

    def symbol_done(self, frame, symbol):
        return self.controller.symbol_done(frame, symbol)


class _RunOn:
    """Controller that never ends the payload, to find where the NCO stops."""

    def __init__(self, mode):
        self.mode = mode

    def header_done(self, frame):
        return self.mode

    def symbol_done(self, frame, symbol):
        return False


def settings_of(case):
    return Settings(**case.get("acq", {}))


def fold_start_of(case):
    return case.get("enable_cycle", ENABLE_CYCLE) + FOLD_AFTER_WRITE


def trim(stream, first_cycle):
    """Drop every event before first_cycle, so that none meets the soft reset."""
    keep = stream.cycles >= first_cycle
    stream.cycles = stream.cycles[keep]
    stream.ticks = stream.ticks[keep]
    stream.lanes = stream.lanes[keep]
    return stream


def marker_offset(stream, cycle):
    """Position of a cycle start against the nearest marker symbol 31, in slots."""
    slot = float(photon.slot_phase(stream, [cycle])[0])
    marker = (code.PREAMBLE_SYMS + 31) * code.FRAME_SLOTS
    return min((slot - (first + marker) for first in stream.burst_first), key=abs)


def marker_burst(stream, cycle):
    """Number of the burst whose marker symbol 31 lies nearest to a cycle start."""
    slot = float(photon.slot_phase(stream, [cycle])[0])
    marker = (code.PREAMBLE_SYMS + 31) * code.FRAME_SLOTS
    return min(range(len(stream.burst_first)),
               key=lambda number: abs(slot - (stream.burst_first[number] + marker)))


@dataclass
class Followed:
    frames:        list
    controller:    object
    syncs:         int
    misses:        int
    news:          int
    last_activity: int
    states:        list
    presets:       list = field(default_factory=list)


def follow(scenario, stream, events, specs, settings, fold_start, limit, restart_delay, log):
    """Fold, presets, sync searches and frames of one epoch, in time order.

    restart_delay is added to every fold start that follows a frame ended
    before its payload, whose latency from the end is not fixed at the ports.
    states collects (cycle, STATUS.STATE) pairs that a host read must see.
    """
    accepted = events.accepted()
    fold = Fold(events.cycles[accepted], events.ticks[accepted])
    controller = top.Controller(scenario, specs)
    runner = rx.FrameRunner(events, scenario.loop, controller)
    last_activity = 0
    frames = []
    states = []
    watching = None
    syncs = misses = news = 0
    presets = []
    while True:
        watch_end = None
        if watching is not None:
            watch_end = watch_stop + DESCRIPTOR_DELAY
        burst_signal = 0
        if watching is not None:
            burst_signal = watching.preset.burst_signal
        preset = fold.run(fold_start, limit, settings, watch_end, burst_signal)
        if preset is None:
            break
        log.append(
            f"preset window {preset.window} hyp {preset.hyp} bin {preset.bin} rate"
            f" {preset.rate:08x} phase {preset.phase:08x} S {preset.signal} S1"
            f" {preset.first_signal} B {preset.background} Y {preset.threshold}"
            f" new {int(preset.new)} fold {preset.fold_start}")
        presets.append(preset)
        if states and states[-1][1] == STATE_SEARCH and states[-1][0] + STATE_MARGIN > \
                preset.window:
            states.pop()

        # a new preamble ends the running payload at the preset
        if preset.new:
            news += 1
            old = frames[-1]
            replay = rx.FrameRunner(events, scenario.loop, _Replay(controller, old.mode))
            cut = replay.run(old.start, old.preset.rate, old.preset.phase, preset.window,
                             rx.STOP_START, sync=SyncSearch(old.preset, settings))
            cut.preset = old.preset
            frames[-1] = cut
            log.append(f"burst {len(frames) - 1}: stop start at cycle"
                       f" {cut.stop_cycle}, {len(cut.symbols)} symbols")

        controller.begin(len(frames))
        sync = SyncSearch(preset, settings)
        frame = runner.run(preset.window, preset.rate, preset.phase, limit, rx.STOP_DATA_END,
                           sync=sync)
        frame.preset = preset
        watching = None
        last_activity = max(last_activity, frame.stop_cycle)
        # A miss ends the frame in window v+2 and the fold starts in v+3.
        # Any other stop_cycle is the first window that the NCO does not run.
        if frame.frame_cycle < 0:
            misses += int(frame.stop == rx.STOP_SYNC_MISS)
            log.append(f"no sync after the preset: stop {frame.stop} at cycle"
                       f" {frame.stop_cycle}, best match {max(sync.matches or [0])}")
            if frame.stop_cycle > preset.window + 2 * STATE_MARGIN:
                states.append((preset.window + STATE_MARGIN, STATE_SYNC))
            states.append((frame.stop_cycle + STATE_MARGIN, STATE_SEARCH))
            if frame.stop == rx.STOP_SYNC_MISS:
                fold_start = frame.stop_cycle + 1 + restart_delay
            else:
                fold_start = frame.stop_cycle + DESCRIPTOR_DELAY + 1 + restart_delay
            continue
        syncs += 1
        frames.append(frame)
        log.append(
            f"burst {len(frames) - 1}: frame pulse at cycle {frame.frame_cycle}, slot"
            f" {marker_offset(stream, frame.frame_cycle):.2f} of marker symbol 31, match"
            f" {sync.matches[-1]} after {len(sync.matches)} symbols; stop {frame.stop} at"
            f" cycle {frame.stop_cycle}, {len(frame.symbols)} symbols")
        if frame.payload_cycle >= 0:
            fold_start = frame.payload_cycle + DESCRIPTOR_DELAY + 1
            watching = frame
            watch_stop = frame.stop_cycle

            # The NCO runs on past the declared payload until loss of signal
            if frame.stop == rx.STOP_NORMAL:
                runner_on = rx.FrameRunner(events, scenario.loop, _RunOn(frame.mode))
                run_on = runner_on.run(preset.window, preset.rate, preset.phase, limit,
                                       rx.STOP_DATA_END, sync=SyncSearch(preset, settings))
                watch_stop = run_on.stop_cycle
                log.append(f"burst {len(frames) - 1}: NCO runs on to {run_on.stop} at cycle"
                           f" {watch_stop}")
        else:
            states.append((frame.stop_cycle + STATE_MARGIN, STATE_SEARCH))
            fold_start = frame.stop_cycle + DESCRIPTOR_DELAY + 1 + restart_delay
    return Followed(frames, controller, syncs, misses, news, last_activity, states, presets)


def outcome(followed):
    """What the records and counters depend on, for comparing two runs."""
    digest = hashlib.sha256()
    for frame in followed.frames:
        digest.update(f"{frame.stop} {frame.mode} {len(frame.symbols)};".encode())
        for symbol in frame.symbols:
            digest.update(symbol.counts.astype(np.int64).tobytes())
    return (followed.syncs, followed.misses, followed.news, digest.hexdigest())


def run_live_epoch(scenario, epoch, specs):
    """Events, fold, presets, frames and records of one epoch through acquisition."""
    settings = settings_of(scenario.case)
    fold_start = fold_start_of(scenario.case)
    sent = scenario.make_bursts(specs)

    # photon stream, placed against the fold or after the lead
    rng = scenario.rng("photons", epoch)
    if "fold_offset_slots" in scenario.case:
        first_tick = fold_start * photon.TICKS_PER_CYCLE + \
            int(round(scenario.case["fold_offset_slots"] * photon.TICKS_PER_SLOT))
    else:
        first_tick = scenario.lead_cycles * photon.TICKS_PER_CYCLE + scenario.slot_phase * 16
    assert first_tick > fold_start * photon.TICKS_PER_CYCLE, "burst starts before the fold"
    stream = photon.generate([b for _, b, _ in sent], scenario.link, rng, first_tick,
                             tail_slots=scenario.tail_slots)
    stream = photon.scatter_lanes(stream, scenario.rng("scatter", epoch))
    stream = trim(stream, fold_start)
    bad = None
    if scenario.bad_window_fraction > 0:
        bad = scenario.rng("bad", epoch).random(stream.cycles.size) < \
            scenario.bad_window_fraction
    events = rx.events_from_stream(stream, bad)
    if bad is not None:
        stream.windows = events.windows
        scenario.log.append(f"epoch {epoch}: {int(bad.sum())} events with a wrong window")
    scenario.log.append(f"epoch {epoch}: {stream.cycles.size} events, {stream.lost} lost at"
                        f" the front end, {stream.total_cycles} cycles, fold from {fold_start}")
    scenario.epoch_holds = []

    # Only bursts with their marker and header intact give a frame. The
    # others must end in a sync miss or a loss of signal in Sync.
    framed = [number for number, spec in enumerate(specs) if spec.framed()]
    followed_specs = [specs[number] for number in framed]
    followed_sent = [sent[number] for number in framed]
    view = copy.copy(stream)
    view.burst_first = [stream.burst_first[number] for number in framed]

    # The block keeps searching after the last event, so presets and sync
    # searches are followed past the end of the stream.
    limit = stream.total_cycles + RUN_ON
    result = follow(scenario, stream, events, followed_specs, settings, fold_start, limit,
                    RESTART_DELAY, scenario.log)
    for delay in scenario.case.get("restart_spread", []):
        other = follow(scenario, stream, events, followed_specs, settings, fold_start, limit,
                       RESTART_DELAY + delay, [])
        if outcome(other) != outcome(result):
            raise SystemExit(f"{scenario.name}: the records depend on the fold restart after a"
                             f" frame end, which differs {delay} windows later")
    frames = result.frames
    controller = result.controller

    if len(frames) != len(framed):
        raise SystemExit(f"{scenario.name}: the model follows {len(frames)} bursts of"
                         f" {len(framed)} that carry a marker and a header")
    for number, frame in zip(framed, frames):
        offset = marker_offset(stream, frame.frame_cycle)
        nearest = marker_burst(stream, frame.frame_cycle)
        if nearest != number or not FRAME_LOW <= offset <= FRAME_HIGH:
            raise SystemExit(f"{scenario.name}: frame pulse of burst {number} lies at slot"
                             f" {offset:.2f} of marker symbol 31 of burst {nearest},"
                             f" not in 10 to 19")

    wanted = scenario.case.get("new_preambles")
    if wanted is not None and result.news != wanted:
        raise SystemExit(f"{scenario.name}: the model finds {result.news} new preambles during"
                         f" a payload, the scenario needs {wanted}")
    wanted = scenario.case.get("sync_misses")
    if wanted is not None and result.misses != wanted:
        raise SystemExit(f"{scenario.name}: the model finds {result.misses} sync misses, the"
                         f" scenario needs {wanted}")

    expected, truth, stats = scenario.assemble(epoch, followed_specs, followed_sent, view,
                                               frames, controller)
    burst_end_checks(scenario, result, expected, stats)
    stats["events"] = int(stream.cycles.size)
    stats["win_errors"] = int(bad.sum()) if bad is not None else 0
    stats["bursts"] = len(frames)
    stats["syncs"] = result.syncs
    stats["misses"] = result.misses
    stats["new"] = result.news
    stats["states"] = result.states
    stats.update(records=expected, headers=controller.headers, specs=followed_specs,
                 event_cycles=stream.cycles, bad_windows=bad)
    last_event = int(stream.cycles[-1]) if stream.cycles.size else 0
    stats["settle"] = max(0, result.last_activity - last_event) + SETTLE
    commands = live_commands(scenario, epoch, settings, stats)
    return stream, frames, expected, commands, truth


def live_commands(scenario, epoch, settings, stats):
    case = scenario.case
    cmds = []
    if epoch > 0:
        cmds += ["# hard reset", f"rst {case.get('reset_cycles', 8)}"]
    cmds += [f"rd {top.REG_ID:03x} {top.ID_VALUE:08x} ffffffff 0",
             f"rd {top.REG_VERSION:03x} {scenario.version():08x} ffffffff 0"]
    loop = scenario.loop
    cmds += [f"wr {top.REG_LOOP_GAIN:03x} {loop.kp | (loop.ki << 8):08x} 0",
             f"wr {top.REG_LOCK_THR:03x} {loop.lock_thr:08x} 0",
             f"wr {top.REG_LOS:03x} {loop.los_syms | (loop.los_level << 8):08x} 0",
             f"wr {REG_ACQ_DETECT:03x} {settings.detect_word():08x} 0",
             f"wr {REG_ACQ_SYNC:03x} {settings.sync_word():08x} 0"]
    if scenario.ready != 1000:
        cmds.append(f"ready {scenario.ready}")
    ctrl = top.CTRL_ENABLE | (scenario.iter_max << 8)
    if scenario.early_stop:
        ctrl |= top.CTRL_ES_EN
    cmds += ["# enable acquisition, with a soft reset that fixes the fold start",
             f"at {case.get('enable_cycle', ENABLE_CYCLE)}",
             f"wr {top.REG_CTRL:03x} {ctrl | top.CTRL_SRST:08x} 0"]
    states = stats["states"] if case.get("state_reads") else []
    if "search_reads" in stats:
        states = sorted(states + stats["search_reads"])
    if states:
        cmds.append("# burst state after the presets that give no frame, and after header errors")
    for cycle, state in states:
        cmds += [f"at {cycle}", f"rd {top.REG_STATUS:03x} {state:08x} 00000007 0"]
    cmds += ["# drain", f"wait_events {case.get('drain_cycles', 400000)}",
             f"wait {stats['settle']}",
             f"wait_done {case.get('drain_cycles', 400000)}", "wait 2000",
             f"rd {top.REG_STATUS:03x} {STATE_SEARCH:08x} 00000007 0"]
    checked = {"BURSTS": stats["bursts"], "CW_ACCEPTED": stats["accepted"],
               "CW_DROPPED": stats["dropped"], "TRUNCATED": stats["truncated"],
               "HDR_FAILED": stats["hdr_failed"], "SYNCS": stats["syncs"],
               "SYNC_MISSES": stats["misses"]}
    if epoch == 0:
        checked["EVENTS"] = stats["events"]
        checked["WIN_ERRORS"] = stats["win_errors"]
    for name, value in checked.items():
        cmds.append(f"rd {top.counter(name):03x} {value:08x} ffffffff 0")
    if case.get("counters"):
        extra, _ = regs.counter_commands(scenario, epoch, stats, checked)
        cmds += extra
    for name in ("CW_DECODED", "CRC_PASSED", "DEC_BUSY"):
        cmds.append(f"show {name} {top.counter(name):03x}")
    return cmds


# -----------------------------------------------------------------------------
# Bursts that end at their declared length
# -----------------------------------------------------------------------------
# Reads of STATUS.STATE over the time with no burst followed, that is from the
# end of each frame to the preset of the next, and for search_after cycles
# after the last one.
SEARCH_STEP  = 32
SEARCH_AFTER = 2000


def search_reads(case, frames):
    step = case.get("search_step", SEARCH_STEP)
    reads = []
    for number, frame in enumerate(frames):
        low = frame.stop_cycle + STATE_MARGIN
        if number + 1 < len(frames):
            high = frames[number + 1].preset.window - STATE_MARGIN
        else:
            high = frame.stop_cycle + case.get("search_after", SEARCH_AFTER)
        reads += [(cycle, STATE_SEARCH) for cycle in range(low, high + 1, step)]
    return reads


def burst_end_checks(scenario, result, expected, stats):
    """Outcome that the specification gives for the case, against the model's own.

    spec_presets, spec_counts and spec_records state what the sent bursts
    must give, so that a model that follows a preset of its own fails here
    rather than setting the expected values.
    """
    case = scenario.case
    wanted = case.get("spec_presets")
    if wanted is not None and len(result.presets) != wanted:
        windows = ", ".join(str(preset.window) for preset in result.presets)
        raise SystemExit(f"{scenario.name}: the model presets in windows {windows}, the sent"
                         f" bursts give {wanted} presets")
    names = {"SYNCS": "syncs", "BURSTS": "bursts", "SYNC_MISSES": "misses",
             "HDR_FAILED": "hdr_failed", "TRUNCATED": "truncated"}
    for name, value in case.get("spec_counts", {}).items():
        model = result.syncs if name == "SYNCS" else \
            result.misses if name == "SYNC_MISSES" else \
            len(result.frames) if name == "BURSTS" else stats[names[name]]
        if model != value:
            raise SystemExit(f"{scenario.name}: the model gives CNT_{name} {model}, the sent"
                             f" bursts give {value}")
    wanted = case.get("spec_records")
    if wanted is not None:
        got = [[record.burst_num, record.cw_num] if record.rec_type == records.REC_CODEWORD
               else [record.burst_num, record.cw_num, record.rec_type] for record in expected]
        if got != wanted:
            raise SystemExit(f"{scenario.name}: the model gives records {got}, the sent bursts"
                             f" give {wanted}")
    if case.get("search_reads"):
        stats["search_reads"] = search_reads(case, result.frames)
