# ==============================================================================
# trace.py : run trace reader and output line formats
# ==============================================================================

import itertools


class TraceError(Exception):
    pass


# -----------------------------------------------------------------------------
# Run trace
# -----------------------------------------------------------------------------
# Field count and hex flags of each run trace record, after the cycle
RUN_FIELDS = {
    "R": (False,),
    "S": (False, False, False, False),
    "W": (True, True, True),
    "T": (False,),
    "E": (),
}


def parse_run_line(text, number, path):
    fields = text.split()
    if len(fields) == 6 and fields[0] == "S":
        try:
            values = [int(fields[2]), int(fields[3]), int(fields[4]), int(fields[5])]
            cycle = int(fields[1])
        except ValueError:
            raise TraceError(f"{path}:{number}: cannot parse '{text}'") from None
        if cycle < 0 or min(values) < 0 or max(values) > 0xFFFF:
            raise TraceError(f"{path}:{number}: value out of range in '{text}'")
        return "S", cycle, values
    kind = fields[0] if fields else ""
    layout = RUN_FIELDS.get(kind)
    if layout is None or len(fields) != len(layout) + 2:
        raise TraceError(f"{path}:{number}: cannot parse '{text}'")
    try:
        cycle = int(fields[1])
        values = [int(field, 16 if hexa else 10) for field, hexa in zip(fields[2:], layout)]
    except ValueError:
        raise TraceError(f"{path}:{number}: cannot parse '{text}'") from None
    if cycle < 0:
        raise TraceError(f"{path}:{number}: negative cycle in '{text}'")
    if kind == "T" and values[0] not in (0, 1):
        raise TraceError(f"{path}:{number}: tready must be 0 or 1 in '{text}'")
    if kind == "R" and values[0] < 1:
        raise TraceError(f"{path}:{number}: reset of no cycles in '{text}'")
    if kind == "S" and any(not 0 <= value < 1 << 16 for value in values):
        raise TraceError(f"{path}:{number}: sample out of range in '{text}'")
    return kind, cycle, values


def parse_run_lines(lines, path, partial=False):
    """Yield (cycle, [(kind, values), ...]) for every cycle named in a trace."""
    events = []
    last = -1
    ended = False
    for number, raw in enumerate(lines, 1):
        text = raw.strip()
        if not text:
            continue
        if ended:
            raise TraceError(f"{path}:{number}: record after the end of the run")
        kind, cycle, values = parse_run_line(text, number, path)
        if cycle < last:
            raise TraceError(f"{path}:{number}: cycle {cycle} is out of order")
        if cycle != last and events:
            yield last, events
            events = []
        last = cycle
        events.append((kind, values))
        ended = kind == "E"
    if events:
        yield last, events
    if last < 0:
        raise TraceError(f"{path}: empty run trace")
    if not ended and not partial:
        raise TraceError(f"{path}: run trace has no end record")


def read_run_trace(path):
    with open(path, encoding="ascii") as handle:
        yield from parse_run_lines(handle, path)


# -----------------------------------------------------------------------------
# Output lines
# -----------------------------------------------------------------------------
def format_drive(kind, cycle, x, y):
    return f"{kind} {cycle} {x:04x} {y:04x}"


def format_beat(cycle, data, last):
    return f"B {cycle} {data:016x} {last}"


def format_read(address, data, resp):
    return f"Q {address:03x} {data:08x} {resp}"


def format_irq(cycle, level):
    return f"I {cycle} {'x' if level is None else level}"


class Outputs:
    """Output lines of one run, by kind."""

    def __init__(self):
        self.drives = []
        self.offloads = []
        self.beats = []
        self.reads = []
        self.irqs = []

    def lines(self):
        timed = [(c, 0, format_drive("F", c, x, y)) for c, x, y in self.drives]
        timed += [(c, 1, format_drive("O", c, x, y)) for c, x, y in self.offloads]
        timed += [(c, 2, format_beat(c, d, l)) for c, d, l in self.beats]
        timed += [(c, 3, format_irq(c, v)) for c, v in self.irqs]
        timed.sort(key=lambda item: item[:2])
        return [text for _, _, text in timed] + [format_read(*read) for read in self.reads]


def parse_output_line(text, number, path, outputs, expected=False):
    fields = text.split()
    kind = fields[0] if fields else ""
    try:
        if kind in ("F", "O") and len(fields) == 4:
            row = (int(fields[1]), int(fields[2], 16), int(fields[3], 16))
            (outputs.drives if kind == "F" else outputs.offloads).append(row)
        elif kind == "B" and len(fields) == 4 and fields[3] in ("0", "1"):
            outputs.beats.append((int(fields[1]), int(fields[2], 16), int(fields[3])))
        elif kind == "Q" and len(fields) == 4:
            outputs.reads.append((int(fields[1], 16), int(fields[2], 16), int(fields[3])))
        elif kind == "I" and len(fields) == 3 and (fields[2] in ("0", "1") or expected and fields[2] == "x"):
            outputs.irqs.append((int(fields[1]), None if fields[2] == "x" else int(fields[2])))
        else:
            raise ValueError
    except ValueError:
        raise TraceError(f"{path}:{number}: cannot parse '{text}'") from None


def read_outputs(path, expected=False):
    outputs = Outputs()
    with open(path, encoding="ascii") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if text:
                parse_output_line(text, number, path, outputs, expected)
    for rows in (outputs.drives, outputs.offloads, outputs.beats, outputs.irqs):
        for (first, *_), (second, *_) in itertools.pairwise(rows):
            if second < first:
                raise TraceError(f"{path}: cycle {second} is out of order")
    return outputs
