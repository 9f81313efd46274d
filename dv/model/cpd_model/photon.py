# =============================================================================
# photon.py : Poisson photon stream generator for the front end
# =============================================================================

import hashlib
from dataclasses import dataclass, field

import numpy as np
from scipy import stats

# -----------------------------------------------------------------------------
# Front-end constants
# -----------------------------------------------------------------------------
TICKS_PER_SLOT  = 16
SLOTS_PER_CYCLE = 8
TICKS_PER_CYCLE = TICKS_PER_SLOT * SLOTS_PER_CYCLE
FE_LANES        = 8
WINDOW_MOD      = 8192
CLOCK_HZ        = 333.0e6


def named_rng(name):
    """Generator seeded from a readable name, stable across runs and hosts."""
    digest = hashlib.sha256(name.encode()).digest()
    return np.random.default_rng(int.from_bytes(digest[:8], "little"))


# -----------------------------------------------------------------------------
# Link and burst description
# -----------------------------------------------------------------------------
@dataclass
class Link:
    ns:          float = 2.0
    nb:          float = 0.05
    ppm:         float = 0.0
    drift_ppm_s: float = 0.0
    pulse_width: float = 1.0


@dataclass
class Burst:
    """One burst as sent: symbol lengths in slots and pulse slots (-1 is none)."""

    sym_slots:  np.ndarray
    pulse:      np.ndarray
    gap_before: int = 0
    marks:      dict = field(default_factory=dict)
    ns:         float = None
    ppm:        float = None


@dataclass
class Stream:
    cycles:       np.ndarray
    lanes:        np.ndarray
    ticks:        np.ndarray
    lost:         int
    slot_starts:  np.ndarray
    burst_first:  list
    total_cycles: int


# -----------------------------------------------------------------------------
# Transmitter slot clock
# -----------------------------------------------------------------------------
def slot_starts(link, first_tick, slots, ppm=None):
    """Tick time of every transmitter slot boundary, slots + 1 values.

    ppm, when given, holds the rate offset of every slot in place of link.ppm.
    """
    index = np.arange(slots, dtype=np.float64)
    seconds = index * TICKS_PER_SLOT / TICKS_PER_CYCLE / CLOCK_HZ
    offset = link.ppm if ppm is None else ppm
    epsilon = (offset + link.drift_ppm_s * seconds) * 1e-6
    length = TICKS_PER_SLOT / (1.0 + epsilon)
    starts = np.empty(slots + 1)
    starts[0] = first_tick
    np.cumsum(length, out=starts[1:])
    starts[1:] += first_tick
    return starts


# -----------------------------------------------------------------------------
# Photon generation
# -----------------------------------------------------------------------------
def generate(bursts, link, rng, first_tick, tail_slots=256, lead_slots=0):
    """Detection events of a run of bursts on one continuous slot clock.

    The first slot of the first burst starts at tick first_tick after
    lead_slots of background. Returns the events grouped by cycle with at
    most FE_LANES in a cycle, and the slot clock for the truth.
    """
    sym_slots = []
    pulse_slot = []
    burst_first = []
    position = lead_slots
    for burst in bursts:
        position += burst.gap_before
        burst_first.append(position)
        sym_slots.append(np.asarray(burst.sym_slots, dtype=np.int64))
        pulse_slot.append(np.asarray(burst.pulse, dtype=np.int64))
        position += int(np.sum(burst.sym_slots))
    total_slots = position + tail_slots

    # A burst with its own rate offset keeps it from the start of its gap to
    # the start of the next gap.
    slot_ppm = None
    if any(burst.ppm is not None for burst in bursts):
        slot_ppm = np.full(total_slots, float(link.ppm))
        for burst, first in zip(bursts, burst_first):
            if burst.ppm is not None:
                slot_ppm[first - burst.gap_before:] = burst.ppm

    # slot clock, anchored so that the lead starts lead_slots before first_tick
    starts = slot_starts(link, 0.0, total_slots, slot_ppm)
    starts += first_tick - starts[lead_slots]

    # signal pulses
    pulse_global = []
    for first, lengths, pulses in zip(burst_first, sym_slots, pulse_slot):
        sym_start = first + np.concatenate(([0], np.cumsum(lengths)[:-1]))
        keep = pulses >= 0
        pulse_global.append(sym_start[keep] + pulses[keep])
    pulse_global = np.concatenate(pulse_global) if pulse_global else np.zeros(0, np.int64)
    if any(burst.ns is not None for burst in bursts):
        level = np.concatenate([np.full(int(np.count_nonzero(np.asarray(burst.pulse) >= 0)),
                                        link.ns if burst.ns is None else burst.ns)
                                for burst in bursts])
        photons = stats.poisson.rvs(level, random_state=rng)
    else:
        photons = stats.poisson.rvs(link.ns, size=pulse_global.size, random_state=rng)
    owner = np.repeat(pulse_global, photons)
    length = starts[owner + 1] - starts[owner]
    offset = 0.5 + (rng.random(owner.size) - 0.5) * link.pulse_width
    signal_time = starts[owner] + offset * length

    # background over the whole span, gaps included
    span_start = 0.0
    span_end = starts[-1]
    rate = link.nb / TICKS_PER_SLOT
    count = stats.poisson.rvs(rate * (span_end - span_start), random_state=rng)
    background_time = span_start + rng.random(count) * (span_end - span_start)

    times = np.concatenate((signal_time, background_time))
    times = times[times >= 0.0]
    ticks = np.sort(np.floor(times).astype(np.int64))
    cycles = ticks // TICKS_PER_CYCLE

    # at most FE_LANES events a cycle, later ones lost at the front end
    rank = np.arange(ticks.size) - np.searchsorted(cycles, cycles, side="left")
    kept = rank < FE_LANES
    lost = int(np.count_nonzero(~kept))

    return Stream(
        cycles=cycles[kept],
        lanes=rank[kept],
        ticks=ticks[kept],
        lost=lost,
        slot_starts=starts,
        burst_first=burst_first,
        total_cycles=int(np.ceil(span_end / TICKS_PER_CYCLE)) + 1,
    )


def scatter_lanes(stream, rng):
    """Place each cycle's events on a random choice of lanes, in time order."""
    lanes = stream.lanes.copy()
    order = np.flatnonzero(np.diff(stream.cycles, prepend=-1) != 0)
    bounds = np.append(order, stream.cycles.size)
    for begin, end in zip(bounds[:-1], bounds[1:]):
        lanes[begin:end] = np.sort(rng.choice(FE_LANES, end - begin, replace=False))
    stream.lanes = lanes
    return stream


# -----------------------------------------------------------------------------
# Truth
# -----------------------------------------------------------------------------
def slot_phase(stream, cycles):
    """Transmitter slot position (in slots, fractional) at the start of each cycle."""
    ticks = np.asarray(cycles, dtype=np.float64) * TICKS_PER_CYCLE
    index = np.arange(stream.slot_starts.size, dtype=np.float64)
    return np.interp(ticks, stream.slot_starts, index)


def slot_cycle(stream, slot, end=False):
    """Cycle that holds the start (or end) of a global transmitter slot."""
    tick = stream.slot_starts[slot + 1] if end else stream.slot_starts[slot]
    if end:
        return int(np.ceil(tick / TICKS_PER_CYCLE)) - 1
    return int(np.floor(tick / TICKS_PER_CYCLE))


# -----------------------------------------------------------------------------
# Event file
# -----------------------------------------------------------------------------
def timestamp(ticks):
    cycle = ticks // TICKS_PER_CYCLE
    return ((cycle % WINDOW_MOD) << 7) | (ticks % TICKS_PER_CYCLE)


def write_events(path, epochs, rng):
    """Write cycles with events as 'epoch cycle mask bad ts0 .. ts7' in hex.

    epochs is a list of Stream objects, one for each time i_rst_n is
    released. A stream may carry its own window numbers (stream.windows) to
    present events in the wrong window, which the bad mask marks. Lanes
    without an event carry random
    timestamps, which the block must ignore.
    """
    with open(path, "w") as out:
        for epoch, stream in enumerate(epochs):
            if stream is None or stream.cycles.size == 0:
                continue
            stamps = timestamp(stream.ticks)
            windows = getattr(stream, "windows", None)
            if windows is not None:
                stamps = (windows.astype(np.int64) << 7) | (stream.ticks % TICKS_PER_CYCLE)
            order = np.flatnonzero(np.diff(stream.cycles, prepend=-1) != 0)
            bounds = np.append(order, stream.cycles.size)
            wrong = stamps >> 7 != stream.cycles % WINDOW_MOD
            for begin, end in zip(bounds[:-1], bounds[1:]):
                lane_ts = rng.integers(0, 1 << 20, FE_LANES)
                mask = 0
                bad = 0
                for k in range(begin, end):
                    lane = int(stream.lanes[k])
                    mask |= 1 << lane
                    bad |= int(wrong[k]) << lane
                    lane_ts[lane] = stamps[k]
                fields = " ".join(f"{int(value):05x}" for value in lane_ts)
                out.write(f"{epoch:x} {int(stream.cycles[begin]):x} {mask:02x} {bad:02x} {fields}\n")
