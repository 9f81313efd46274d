# =============================================================================
# cwbuf_ref.py : count buffer reference and scenario writer
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "chest"))
from chest_ref import estimate  # noqa: E402

FIELD = {"none": 0, "preamble": 1, "sync": 2, "header": 3, "pad": 4, "payload": 5}
SYMBOLS = {16: 4200, 32: 3360, 64: 2800, 128: 2400}
SEG_SYMBOLS = {32: 210, 64: 175, 128: 150}
INFO_POS = [3, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15]
EST_READY = 11
SEG_WORDS = 600


# -----------------------------------------------------------------------------
# Format and buffer rules
# -----------------------------------------------------------------------------
def header_code(m, rate, count_minus1):
    info = m | (rate << 2) | (count_minus1 << 4)
    bits = [0] * 16
    for index, position in enumerate(INFO_POS):
        bits[position] = (info >> index) & 1
    for k in (1, 2, 4, 8):
        bits[k] = 0
        for p in range(1, 16):
            if p != k and p & k:
                bits[k] ^= bits[p]
    bits[0] = 0
    for p in range(1, 16):
        bits[0] ^= bits[p]
    return bits


def header_decode(bits, max_m):
    syndrome = 0
    for p in range(1, 16):
        if bits[p]:
            syndrome ^= p
    parity = sum(bits) & 1
    fixed = list(bits)
    if parity:
        fixed[syndrome] ^= 1
    info = sum(fixed[p] << i for i, p in enumerate(INFO_POS))
    m, rate, count = info & 3, (info >> 2) & 3, info >> 4
    ok = not (parity == 0 and syndrome != 0) and rate != 3 and not (max_m == 64 and m == 3)
    return ok, parity == 1, m, rate, count


def mode_word(m, rate, count_minus1):
    return (m << 9) | (rate << 7) | count_minus1


def two_half(order, max_m):
    return order >= 64 if max_m == 128 else order >= 32


def segments(order):
    if order == 16:
        starts = [525 * e // 2 if e % 2 == 0 else 525 * (e - 1) // 2 + 263 for e in range(16)]
        lengths = [263 if e % 2 == 0 else 262 for e in range(16)]
    else:
        lengths = [SEG_SYMBOLS[order]] * 16
        starts = [SEG_SYMBOLS[order] * e for e in range(16)]
    return starts, lengths


def segment_words(counts, order):
    # counts: symbols x order array of one codeword
    starts, lengths = segments(order)
    words = np.zeros((16, SEG_WORDS), dtype=object)
    nwords = []
    for e in range(16):
        slots = counts[starts[e]:starts[e] + lengths[e]].reshape(-1)
        count = (len(slots) + 31) // 32
        padded = np.zeros(count * 32, dtype=np.int64)
        padded[:len(slots)] = slots
        for w in range(count):
            value = 0
            for j in range(32):
                value |= int(padded[32 * w + j]) << (4 * j)
            words[e, w] = value
        nwords.append(count)
    return words, nwords


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
class Stream:
    def __init__(self, rng, density):
        self.rng = rng
        self.density = density
        self.lines = []
        self.abort_at = set()
        self.srst_at = set()
        self.fm = (0, 0)

    def cycle(self):
        return len(self.lines)

    def idle(self, cycles):
        for _ in range(cycles):
            self.emit(None)

    def emit(self, beat):
        while beat is not None and self.rng.random() > self.density:
            self.emit(None)
        index = len(self.lines)
        abort = int(index in self.abort_at)
        srst = int(index in self.srst_at)
        if beat is None:
            self.lines.append(f"0 0 0 0 000 00000000 {abort} {self.fm[0]} {self.fm[1]:03x} {srst} 0")
        else:
            field, first, last, guard, word = beat
            self.lines.append(f"1 {field} {first} {last} {guard:03x} {word:08x} {abort} "
                              f"{self.fm[0]} {self.fm[1]:03x} {srst} 0")
        return index

    def force_start(self, index):
        fields = self.lines[index].split()
        fields[10] = "1"
        self.lines[index] = " ".join(fields)

    def frame_symbols(self, field, count, slot=None):
        for _ in range(count):
            lanes = self.rng.integers(0, 2, 16)
            lanes[0] = lanes[8] = 0
            if slot is not None:
                lanes[slot] = 1
            self.symbol(FIELD[field], lanes, guard=int(self.rng.integers(0, 4)))

    def symbol(self, field, slots, guard):
        beats = len(slots) // 8
        last_index = None
        for b in range(beats):
            word = 0
            for j in range(8):
                word |= int(slots[8 * b + j]) << (4 * j)
            last_index = self.emit((field, int(b == 0), int(b == beats - 1),
                                    guard if b == beats - 1 else 0x1aa, word))
        return last_index

    def header(self, bits, noise=False, symbols=None):
        symbols = 8 * len(bits) if symbols is None else symbols
        for index in range(symbols):
            bit = bits[index // 8]
            lanes = self.rng.integers(0, 3, 16) if noise else np.zeros(16, dtype=int)
            lanes[0] = 0 if bit else 1
            lanes[8] = 1 if bit else 0
            if noise:
                lanes[0] += int(self.rng.integers(0, 2))
                lanes[8] += int(self.rng.integers(0, 2))
            self.symbol(FIELD["header"], lanes, guard=0)


class Scenario:
    def __init__(self, name, max_m, seed, density=0.8):
        self.name = name
        self.max_m = max_m
        self.rng = np.random.default_rng(seed)
        self.stream = Stream(self.rng, density)
        self.events = []
        self.codewords = []
        self.burst = 0
        self.settings = {"stall_until": 0, "hold16": 3000, "hold": 3000}

    def preamble(self, symbols):
        self.stream.frame_symbols("preamble", symbols, slot=0)
        self.stream.frame_symbols("sync", min(symbols, 32), slot=5)

    def header_only(self, bits, noise=False, preamble=True):
        if preamble:
            self.preamble(2)
        self.stream.header(bits, noise)
        done = self.stream.cycle() - 1
        forced, word = self.stream.fm
        if forced:
            m, rate, count = word >> 9, (word >> 7) & 3, word & 127
            ok = rate != 3 and not (self.max_m == 64 and m == 3)
            corrected = False
        else:
            ok, corrected, m, rate, count = header_decode(bits, self.max_m)
        self.events.append((done + 2, 0, f"H {int(ok)} {int(corrected)} {mode_word(m, rate, count):03x}"))
        number = self.burst
        self.burst += 1
        self.stream.frame_symbols("pad", 2)
        return ok, m, rate, count, number

    def burst_with_payload(self, m, rate, count_minus1, full_frame=False, sent=None,
                           abort_after=None):
        order = 16 << m
        if full_frame:
            self.preamble(510)
        ok, m, rate, count, number = self.header_only(header_code(m, rate, count_minus1))
        assert ok
        self.stream.frame_symbols("pad", 6)
        sent = count_minus1 + 1 if sent is None else sent
        for cw in range(sent):
            counts = self.rng.integers(0, 16, (SYMBOLS[order], order))
            counts[self.rng.random((SYMBOLS[order], order)) < 0.5] = 0
            guards = self.rng.integers(0, 12, SYMBOLS[order])
            starts, _ = segments(order)
            record = {"burst": number, "cw": cw, "m": m, "rate": rate, "counts": counts,
                      "sd": int(counts.sum()), "sg": int(guards.sum()), "first": None,
                      "second": None, "last": None, "cut": False}
            limit = SYMBOLS[order] if abort_after is None or cw != sent - 1 else abort_after
            for symbol in range(limit):
                index = self.stream.symbol(FIELD["payload"], counts[symbol], int(guards[symbol]))
                beat0 = index - order // 8 + 1
                if symbol == 0:
                    record["first"] = self.first_beat_cycle(beat0, order)
                if two_half(order, self.max_m) and symbol == starts[8]:
                    record["second"] = self.first_beat_cycle(beat0, order)
                record["last"] = index
            if limit < SYMBOLS[order]:
                record["cut"] = True
                self.stream.idle(3)
                self.stream.abort_at.add(self.stream.cycle())
                self.stream.idle(3)
            self.codewords.append(record)
        if abort_after is None:
            self.events.append((record["last"] + 1, 3, "B"))
        return number

    def burst_cut_by_start(self, m, rate, count_minus1, sent, cut_symbol):
        """Burst whose codeword sent-1 ends at the first beat of cut_symbol.

        That beat carries a forced fill start, as if a new burst had begun
        there. The start takes the beat, so the codeword claims nothing in it
        and gives back the halves that it already holds.
        """
        order = 16 << m
        ok, m, rate, count, number = self.header_only(header_code(m, rate, count_minus1))
        assert ok
        self.stream.frame_symbols("pad", 6)
        starts, _ = segments(order)
        for cw in range(sent):
            counts = self.rng.integers(0, 16, (SYMBOLS[order], order))
            guards = self.rng.integers(0, 12, SYMBOLS[order])
            record = {"burst": number, "cw": cw, "m": m, "rate": rate, "counts": counts,
                      "sd": int(counts.sum()), "sg": int(guards.sum()), "first": None,
                      "second": None, "last": None, "cut": cw == sent - 1}
            limit = cut_symbol if record["cut"] else SYMBOLS[order]
            for symbol in range(limit):
                index = self.stream.symbol(FIELD["payload"], counts[symbol], int(guards[symbol]))
                if symbol == 0:
                    record["first"] = self.first_beat_cycle(index, order)
                if two_half(order, self.max_m) and symbol == starts[8]:
                    record["second"] = self.first_beat_cycle(index, order)
                record["last"] = index
            if record["cut"]:
                word = sum(int(counts[limit][j]) << (4 * j) for j in range(8))
                index = self.stream.emit((FIELD["payload"], 1, 0, 0x1aa, word))
                self.stream.force_start(index)
                record["last"] = index
                self.stream.idle(8)
            self.codewords.append(record)
        return number

    def first_beat_cycle(self, guess, order):
        # The first beat of the symbol is the valid line order/8 beats back
        index = len(self.stream.lines) - 1
        beats = 0
        while True:
            if self.stream.lines[index][0] == "1":
                beats += 1
                if beats == order // 8:
                    return index
            index -= 1

    # -------------------------------------------------------------------------
    # Ring allocation and decoder schedule
    # -------------------------------------------------------------------------
    def resolve(self):
        state = ["F"] * 4
        two = [False] * 4
        alloc = 0
        desc_ptr = 0
        free_ptr = 0
        held = None
        claims = {}
        for record in self.codewords:
            claims.setdefault(record["first"], []).append(("first", record))
            if record["second"] is not None:
                claims.setdefault(record["second"], []).append(("second", record))
        full_at = {}
        accepted = []
        dropped_bursts = set()
        horizon = len(self.stream.lines) + 200000
        pending = sorted(set(claims) | {r["last"] for r in self.codewords})
        cycle = 0
        free_cycle = None
        queue = []
        while cycle < horizon:
            if cycle in self.stream.srst_at:
                state = ["F"] * 4
                alloc = desc_ptr = free_ptr = 0
                held = None
                queue = []
                full_at = {}
                for record in self.codewords:
                    if record["first"] is not None and record["first"] <= cycle \
                            and record["last"] >= cycle:
                        record["dropped"] = True
                cycle += 1
                continue
            freeing = set()
            if held is not None and cycle == free_cycle:
                freeing = {held["hb"]} | ({(held["hb"] + 1) % 4} if held["two"] else set())
            for kind, record in claims.get(cycle, []):
                if record["burst"] in dropped_bursts:
                    continue
                order = 16 << record["m"]
                ok = state[alloc] == "F" or alloc in freeing
                if kind == "first":
                    if ok:
                        record["hb"] = alloc
                        record["two"] = two_half(order, self.max_m)
                        state[alloc] = "L"
                        two[alloc] = record["two"]
                        alloc = (alloc + 1) % 4
                    else:
                        record["dropped"] = True
                        dropped_bursts.add(record["burst"])
                        self.events.append((cycle + 1, 2, f"D {record['cw']}"))
                elif not record.get("dropped") and not record.get("cut_done"):
                    if ok:
                        state[alloc] = "L"
                        two[alloc] = False
                        alloc = (alloc + 1) % 4
                    else:
                        record["dropped"] = True
                        dropped_bursts.add(record["burst"])
                        self.events.append((cycle + 1, 2, f"D {record['cw']}"))
                        state[record["hb"]] = "F"
                        alloc = record["hb"]
            for record in self.codewords:
                if record["cut"] and record.get("hb") is not None and not record.get("dropped") \
                        and not record.get("cut_done") and cycle > record["last"] + 3:
                    record["cut_done"] = True
                    state[record["hb"]] = "F"
                    if record["two"] and record["second"] is not None and record["second"] <= record["last"]:
                        state[(record["hb"] + 1) % 4] = "F"
                    alloc = record["hb"]
                if record["last"] == cycle and not record.get("dropped") and not record["cut"] \
                        and record.get("hb") is not None:
                    self.events.append((cycle + 1, 1, f"A {record['burst']} {record['cw']}"))
                    full_at[cycle + EST_READY] = record
            if cycle in full_at:
                record = full_at.pop(cycle)
                state[record["hb"]] = "U"
                if record["two"]:
                    state[(record["hb"] + 1) % 4] = "U"
                queue.append(record)
            for hb in freeing:
                state[hb] = "F"
            if freeing:
                free_ptr = (free_ptr + (2 if held["two"] else 1)) % 4
                held = None
            if held is None and queue and cycle >= self.settings["stall_until"] \
                    and state[desc_ptr] == "U" and cycle > (free_cycle or -1):
                record = queue.pop(0)
                assert record["hb"] == desc_ptr
                hold = self.settings["hold16"] if record["m"] == 0 else self.settings["hold"]
                held = record
                free_cycle = cycle + 1 + hold
                state[record["hb"]] = "D"
                if record["two"]:
                    state[(record["hb"] + 1) % 4] = "D"
                desc_ptr = (desc_ptr + (2 if record["two"] else 1)) % 4
                accepted.append(record)
                self.settings["end"] = free_cycle
            if cycle > len(self.stream.lines) and held is None and not queue and not full_at:
                break
            cycle += 1
        return accepted

    def burst_done_events(self, bursts):
        for number, last_cycle in bursts:
            self.events.append((last_cycle + 1, 3, "B"))

    def write(self, out):
        path = os.path.join(out, self.name)
        os.makedirs(path, exist_ok=True)
        accepted = self.resolve()
        with open(os.path.join(path, "stim.txt"), "w", encoding="ascii") as handle:
            handle.write("\n".join(self.stream.lines) + "\n")
        events = sorted(self.events, key=lambda item: (item[0], item[1]))
        with open(os.path.join(path, "events.txt"), "w", encoding="ascii") as handle:
            handle.write("".join(text + "\n" for _, _, text in events))
        with open(os.path.join(path, "desc.txt"), "w", encoding="ascii") as handle:
            for k, record in enumerate(accepted):
                order = 16 << record["m"]
                table, ns, nb = estimate(record["sd"], record["sg"], record["m"])
                packed = sum(entry << (6 * i) for i, entry in enumerate(table))
                words, nwords = segment_words(record["counts"], order)
                handle.write(f"{record['hb']} {int(record['two'])} {record['m']} {record['rate']} "
                             f"{record['burst']:04x} {record['cw']:02x} {packed:024x} "
                             f"{ns:04x} {nb:04x} {nwords[0]} {nwords[1]}\n")
                with open(os.path.join(path, f"cw_{k}.hex"), "w", encoding="ascii") as words_file:
                    for e in range(16):
                        for w in range(SEG_WORDS):
                            words_file.write(f"{words[e, w]:032x}\n")
        with open(os.path.join(path, "settings.txt"), "w", encoding="ascii") as handle:
            handle.write(f"{self.settings['stall_until']} {self.settings['hold16']} "
                         f"{self.settings['hold']} {len(accepted)}\n")


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
def header_scenario(max_m, seed):
    scenario = Scenario("header", max_m, seed)
    rng = scenario.rng
    for m, rate, count in ((0, 2, 19), (3, 0, 127), (1, 1, 0), (2, 2, 77)):
        bits = header_code(m, rate, count)
        scenario.header_only(bits, noise=True)
        for position in range(16):
            flipped = list(bits)
            flipped[position] ^= 1
            scenario.header_only(flipped)
    bits = header_code(2, 1, 5)
    for first in range(16):
        for second in range(first + 1, 16):
            flipped = list(bits)
            flipped[first] ^= 1
            flipped[second] ^= 1
            scenario.header_only(flipped)
    scenario.header_only(header_code(1, 3, 4))
    scenario.header_only(header_code(3, 1, 4))
    scenario.stream.fm = (1, mode_word(2, 0, 9))
    scenario.header_only([int(b) for b in rng.integers(0, 2, 16)])
    scenario.stream.fm = (1, mode_word(3, 2, 1))
    scenario.header_only(header_code(0, 0, 0))
    scenario.stream.fm = (1, mode_word(1, 3, 1))
    scenario.header_only(header_code(0, 0, 0))
    scenario.stream.fm = (0, 0)
    scenario.header_only(header_code(0, 2, 3))
    return scenario


def header_abort_scenario(max_m, seed):
    # A start abandons a header after some of its symbols, and the next header
    # follows with no beat of another field in between, as after a forced start
    scenario = Scenario("header_abort", max_m, seed)
    for cut, (m, rate, count) in ((1, (0, 2, 3)), (40, (1, 1, 9)), (127, (2, 0, 0))):
        scenario.preamble(2)
        scenario.stream.header(header_code(3, 2, 100), symbols=cut)
        scenario.stream.idle(2)
        scenario.stream.abort_at.add(scenario.stream.cycle())
        scenario.stream.idle(2)
        scenario.header_only(header_code(m, rate, count), preamble=False)
    scenario.burst_with_payload(0, 2, 0)
    return scenario


def fill_scenario(max_m, m, seed):
    scenario = Scenario(f"fill_m{16 << m}", max_m, seed)
    scenario.burst_with_payload(m, 2, 2)
    return scenario


def ring_scenario(max_m, seed):
    big = 3 if max_m == 128 else 2
    scenario = Scenario("ring", max_m, seed, density=0.8)
    scenario.settings["hold"] = 17700 if big == 3 else 12000
    scenario.settings["hold16"] = 8720
    scenario.burst_with_payload(big, 0, 1, full_frame=True)
    scenario.burst_with_payload(0, 2, 0, full_frame=True)
    scenario.burst_with_payload(big, 0, 1, full_frame=True)
    return scenario


def drop_scenario(max_m, seed):
    scenario = Scenario("drop", max_m, seed, density=0.9)
    scenario.burst_with_payload(0, 2, 2)
    scenario.burst_with_payload(2, 1, 1)
    scenario.burst_with_payload(0, 2, 2)
    scenario.settings["stall_until"] = len(scenario.stream.lines) + 100
    return scenario


def abort_scenario(max_m, seed):
    scenario = Scenario("abort", max_m, seed, density=0.8)
    scenario.burst_with_payload(2, 1, 3, sent=2, abort_after=700)
    scenario.burst_with_payload(0, 0, 1)
    scenario.burst_with_payload(2, 0, 2, sent=1, abort_after=2000)
    scenario.burst_with_payload(1, 2, 1)
    return scenario


def same_cycle_scenario(max_m, seed, late):
    scenario = Scenario("free_late" if late else "free_same", max_m, seed, density=0.9)
    scenario.burst_with_payload(0, 2, 4)
    first, fifth = scenario.codewords[0], scenario.codewords[4]
    # Free of codeword 0 lands on the claim of codeword 4, or one cycle after it
    scenario.settings["hold16"] = fifth["first"] - (first["last"] + EST_READY) - 1 + int(late)
    return scenario


def srst_scenario(max_m, seed):
    scenario = Scenario("srst", max_m, seed, density=0.8)
    scenario.burst_with_payload(0, 2, 1)
    start = scenario.codewords[1]["first"] + 6000
    end = scenario.codewords[1]["last"] + 1
    for index in range(start, start + 4):
        fields = scenario.stream.lines[index].split()
        fields[9] = "1"
        scenario.stream.lines[index] = " ".join(fields)
    scenario.stream.srst_at.update(range(start, start + 4))
    scenario.events = [event for event in scenario.events if not start <= event[0] <= end]
    scenario.burst_with_payload(0, 2, 0)
    scenario.burst_with_payload(1, 1, 1)
    return scenario


def start_scenario(max_m, seed):
    # Forced starts at the beat that claims the second half, and later in the
    # second half, then traffic that needs every half-buffer back
    big = 2 if max_m == 128 else 1
    scenario = Scenario("start_claim", max_m, seed, density=0.9)
    starts, _ = segments(16 << big)
    scenario.burst_cut_by_start(big, 1, 3, 2, starts[8])
    scenario.burst_cut_by_start(big, 2, 1, 1, starts[12] + 3)
    scenario.burst_with_payload(big, 0, 1)
    scenario.burst_with_payload(0, 2, 1)
    scenario.burst_with_payload(big, 1, 0)
    return scenario


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--max-m", type=int, default=128)
    parser.add_argument("--only", default=None)
    args = parser.parse_args()
    modes = [0, 1, 2, 3] if args.max_m == 128 else [0, 1, 2]
    scenarios = [header_scenario(args.max_m, 1), header_abort_scenario(args.max_m, 2)]
    scenarios += [fill_scenario(args.max_m, m, 10 + m) for m in modes]
    scenarios += [ring_scenario(args.max_m, 20), drop_scenario(args.max_m, 21),
                  abort_scenario(args.max_m, 22), same_cycle_scenario(args.max_m, 23, False),
                  same_cycle_scenario(args.max_m, 23, True), srst_scenario(args.max_m, 24),
                  start_scenario(args.max_m, 25)]
    names = []
    for scenario in scenarios:
        if args.only and scenario.name != args.only:
            continue
        scenario.write(args.out)
        names.append(scenario.name)
    with open(os.path.join(args.out, "scenarios.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(names) + "\n")


if __name__ == "__main__":
    main()
