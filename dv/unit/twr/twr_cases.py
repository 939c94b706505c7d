"""Stimulus on the unpacker bus and the expected tower rows, flags and statistics of twr."""

import argparse
import pathlib

import numpy as np

SLOTS = 32
TOWERS = 2048
ROW_TOWERS = 64
ROWS = 32
PARTIALS_MAX = 4
SUM16_MAX = 0xFFFF
FLAG_TOWER = 8
EVENT_LATENCY = 1          # last word to twr_event_*
ROW_LATENCY = 4            # last word to row 0
CHIP_STAT_TOWER = 0x280 + 8
OTHER_ADDRESS = 0x280 + 3


def slot_of(tower):
    """Lane t mod 16 and slot (t div 16) mod 2 give unp slot 2 * lane + slot."""
    return 2 * (tower % 16) + (tower // 16) % 2


def towers_of_slot(slot):
    lane, half = slot // 2, slot % 2
    return [t for t in range(TOWERS) if t % 16 == lane and (t // 16) % 2 == half]


class Timeline:
    def __init__(self):
        self.lines = []

    def at(self, cycle):
        while len(self.lines) <= cycle:
            self.lines.append(dict(rst=0, valid=0, first=0, last=0, seq=0, partials={},
                                   cfg=None, stat_clear=0))
        return self.lines[cycle]

    def reset(self, start, cycles):
        for cycle in range(start, start + cycles):
            self.at(cycle)["rst"] = 1
        return start + cycles

    def event(self, start, seq, words, partials):
        """partials maps word (1 to words - 2) to a list of (tower, energy)."""
        for word in range(words):
            line = self.at(start + word)
            line.update(valid=1, first=int(word == 0), last=int(word == words - 1), seq=seq)
        for word, records in partials.items():
            assert 1 <= word <= words - 2
            line = self.at(start + word)
            for tower, energy in records:
                slot = slot_of(tower)
                assert slot not in line["partials"], "two partials in one slot"
                line["partials"][slot] = (tower, energy)
        return start + words

    def read(self, cycle, address=CHIP_STAT_TOWER, write=0):
        self.at(cycle)["cfg"] = (address, write)


# REFERENCE
def expected_outputs(lines, cycles):
    """Outputs seen in each cycle, from the specification."""
    rows = [None] * cycles
    events = [None] * cycles
    answers = [(0, 0)] * cycles
    open_event = None
    statistic = 0
    pending = []            # (cycle seen, kind, payload)
    summary = dict(events=0, flagged=0, saturated=0, rows=0, cut=0)

    for cycle, line in enumerate(lines):
        # Outputs due in this cycle
        keep = []
        for due, kind, payload in pending:
            if due == cycle:
                if kind == "row":
                    rows[cycle] = payload
                    summary["rows"] += 1
                else:
                    events[cycle] = payload
            else:
                keep.append((due, kind, payload))
        pending = keep

        if line["rst"]:
            summary["cut"] += len({p[2][0] for p in pending if p[1] == "row"}) + int(
                open_event is not None)
            pending = []
            open_event = None
            statistic = 0
            continue

        # Statistic as seen by a read in this cycle, answered in the next
        if line["cfg"] is not None and cycle + 1 < cycles:
            address, write = line["cfg"]
            hit = int(address == CHIP_STAT_TOWER)
            answers[cycle + 1] = (hit, statistic if hit and not write else 0)

        # The event flag seen in this cycle counts at its end
        flagged_now = events[cycle] is not None and events[cycle][1] >> FLAG_TOWER & 1
        if line["stat_clear"]:
            statistic = 0
        elif flagged_now:
            statistic = min(statistic + 1, 0xFFFFFFFF)

        if not line["valid"]:
            continue
        if line["first"]:
            open_event = dict(seq=line["seq"], counts=[0] * TOWERS, sums=[0] * TOWERS,
                              overflow=False)
            continue
        if open_event is None:
            continue
        for slot in sorted(line["partials"]):
            tower, energy = line["partials"][slot]
            if open_event["counts"][tower] == PARTIALS_MAX:
                open_event["overflow"] = True
                continue
            open_event["counts"][tower] += 1
            open_event["sums"][tower] += energy
        if line["last"]:
            sums = open_event["sums"]
            seq = open_event["seq"]
            flags = int(open_event["overflow"]) << FLAG_TOWER
            pending.append((cycle + EVENT_LATENCY, "event", (seq, flags)))
            nonzero = sum(1 for value in sums if value)
            saturated = int(any(value > SUM16_MAX for value in sums))
            for row in range(ROWS):
                packed = 0
                for position in range(ROW_TOWERS):
                    value = min(sums[ROW_TOWERS * row + position], SUM16_MAX)
                    packed |= value << (16 * position)
                last = row == ROWS - 1
                pending.append((cycle + ROW_LATENCY + row, "row",
                                (seq, row, packed, nonzero if last else 0,
                                 saturated if last else 0)))
            summary["events"] += 1
            summary["flagged"] += int(open_event["overflow"])
            summary["saturated"] += saturated
            open_event = None
    assert not pending, "the timeline ends before every output"
    return rows, events, answers, summary


# CASES
def full_occupancy(rng):
    """Every tower one partial; slot k carries its 64 towers in words 1 to 64 (P = 8)."""
    partials = {}
    for slot in range(SLOTS):
        towers = rng.permutation(towers_of_slot(slot))
        for word, tower in enumerate(towers, start=1):
            partials.setdefault(word, []).append((int(tower), int(rng.integers(0, 1 << 16))))
    return partials


def four_each(rng, towers_per_slot):
    """Four partials per tower on consecutive words of its slot, towers in random order."""
    partials = {}
    for slot in range(SLOTS):
        towers = rng.permutation(towers_of_slot(slot))[:towers_per_slot]
        word = 1
        for tower in towers:
            for _ in range(PARTIALS_MAX):
                partials.setdefault(word, []).append((int(tower), int(rng.integers(0, 1 << 16))))
                word += 1
    return partials


def fifth_partials(rng):
    """Towers with five and six partials, some back to back, some spread, with zero energies."""
    partials = {}

    def put(word, tower, energy):
        partials.setdefault(word, []).append((tower, energy))

    for tower, energy in ((5, 0), (1000, 0)):
        for word in range(1, 7):     # six back to back
            put(word, tower, energy if word < 5 else 9)
    for word in (2, 9, 20, 33, 47):  # five spread
        put(word, 2047, 100 + word)
    for word in (10, 11, 12, 13):    # four exactly, no flag from it
        put(word, 64, 0xFFFF)
    for slot in range(SLOTS):        # background, at most four per tower
        tower = towers_of_slot(slot)[int(rng.integers(3, 64))]
        for word in (40, 41):
            if not any(t == tower or slot_of(t) == slot for t, _ in partials.get(word, [])):
                put(word, tower, int(rng.integers(0, 1 << 16)))
    return partials


def saturation(rng):
    partials = {}
    cases = (
        (0, 1, [0xFFFF] * 4),                 # 0x3FFFC saturates
        (1, 1, [0xFFFF]),                     # exactly 0xFFFF does not
        (2, 1, [0x8000, 0x8000]),             # 0x10000 saturates
        (63, 1, [0x7FFF, 0x7FFF, 0x0001]),
        (2046, 1, [1, 2, 3, 4]),
        (1984, 5, [0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF]),
        (int(rng.integers(0, TOWERS)) | 0x20, 20, [0xFFFE, 1]),
    )
    for tower, first_word, energies in cases:
        for word, energy in enumerate(energies, start=first_word):
            partials.setdefault(word, []).append((tower, energy))
    return partials


def random_sparse(rng, words, density, fifth=False, edges=False):
    """Random partials on words 1 to words - 2, at most four per tower unless fifth is set."""
    partials = {}
    counts = {}
    for word in range(1, words - 1):
        records = []
        for slot in range(SLOTS):
            if rng.random() >= density:
                continue
            towers = towers_of_slot(slot)
            tower = towers[int(rng.integers(0, 8))] if rng.random() < 0.5 else \
                towers[int(rng.integers(0, 64))]
            limit = PARTIALS_MAX + (1 if fifth else 0)
            if counts.get(tower, 0) >= limit:
                continue
            counts[tower] = counts.get(tower, 0) + 1
            energy = int(rng.choice([0, 1, 0xFFFF, int(rng.integers(0, 1 << 16))]))
            records.append((tower, energy))
        if records:
            partials[word] = records
    if edges:
        # First and last tower words, in row 0 and row 31, so the drain reads the last write
        partials.setdefault(1, [])
        partials.setdefault(words - 2, [])
        for word, tower in ((1, 0x7C0), (words - 2, 0), (words - 2, 0x7FF)):
            if all(slot_of(t) != slot_of(tower) for t, _ in partials[word]):
                partials[word].append((tower, 0x1234))
    return partials


def build(rng):
    timeline = Timeline()
    cases = []
    cycle = timeline.reset(0, 4)
    cycle += 4
    timeline.read(cycle - 2)

    def gap(count):
        nonlocal cycle
        cycle += count

    def event(name, seq, p, partials, words=None):
        nonlocal cycle
        words = words or 9 * p
        cases.append((name, cycle, seq))
        cycle = timeline.event(cycle, seq, words, partials)

    event("full occupancy, P = 8", 0xFFFE, 8, full_occupancy(rng))
    event("four partials on each of 1696 towers, P = 24", 0xFFFF, 24, four_each(rng, 53))
    gap(5)
    # A unit-level stress past the packet capacity: all 2048 towers with four partials each
    event("four partials on every tower, 258 words", 0x0000, 0, four_each(rng, 64), words=258)
    event("fifth and sixth partials, P = 6", 0x0001, 6, fifth_partials(rng))
    timeline.read(cycle + 3)
    event("18-bit sums and saturation, P = 6", 0x0002, 6, saturation(rng))
    timeline.read(cycle - 40)
    event("no partials, P = 6", 0x0003, 6, {})
    timeline.read(cycle - 50, OTHER_ADDRESS)
    timeline.read(cycle - 48, CHIP_STAT_TOWER, write=1)

    # Back to back at P = 6
    for index in range(10):
        event(f"back to back {index}, P = 6", 0x0004 + index, 6,
              random_sparse(rng, 54, 0.6, fifth=index % 3 == 1, edges=index % 2 == 0))
        if index == 4:
            timeline.read(cycle - 20)
            timeline.at(cycle - 10)["stat_clear"] = 1
            timeline.read(cycle - 9)
    timeline.read(cycle + 2)
    gap(60)
    timeline.read(cycle)

    # Core reset in the middle of an event's tower section
    start = cycle
    event("cut by a reset", 0x0100, 6, random_sparse(rng, 54, 0.8, fifth=True))
    reset_at = start + 25
    for offset in range(reset_at, cycle):
        line = timeline.at(offset)
        line.update(valid=0, first=0, last=0, partials={})
    cycle = timeline.reset(reset_at, 3)
    timeline.read(cycle)
    # First word in the first cycle after the reset, and towers left by the cut event
    event("first cycle after a reset", 0x0200, 6, random_sparse(rng, 54, 0.5, edges=True))
    event("back to back after the reset", 0x0201, 6, random_sparse(rng, 54, 0.7, fifth=True))
    event("reusing the cut event's half", 0x0202, 6, random_sparse(rng, 54, 0.5))

    # Core reset while an event drains
    event("cut in its drain", 0x0203, 6, random_sparse(rng, 54, 0.7))
    cycle = timeline.reset(cycle + 10, 1)
    event("first after the second reset", 0x0300, 6, random_sparse(rng, 54, 0.5, fifth=True))
    event("last", 0x0301, 12, random_sparse(rng, 108, 0.9, fifth=True, edges=True))
    timeline.read(cycle + 2)
    gap(ROW_LATENCY + ROWS + 4)
    timeline.at(cycle)
    return timeline, cases


def hex_field(value, bits):
    return f"{value:0{(bits + 3) // 4}x}"


def write_files(folder, timeline, rows, events, answers):
    with open(folder / "twr_stimulus.txt", "w") as stimulus:
        for line in timeline.lines:
            valid_mask = 0
            indices = 0
            energies = 0
            for slot, (tower, energy) in line["partials"].items():
                valid_mask |= 1 << slot
                indices |= tower << (11 * slot)
                energies |= energy << (16 * slot)
            address, write = line["cfg"] if line["cfg"] is not None else (0, 0)
            fields = [line["rst"], line["valid"], line["first"], line["last"],
                      hex_field(line["seq"], 16), hex_field(valid_mask, 32),
                      hex_field(indices, 11 * SLOTS), hex_field(energies, 16 * SLOTS),
                      int(line["cfg"] is not None), write, hex_field(address, 14),
                      line["stat_clear"]]
            stimulus.write(" ".join(str(field) for field in fields) + "\n")
    with open(folder / "twr_expected.txt", "w") as expected:
        for cycle in range(len(timeline.lines)):
            seq, row, packed, nonzero, saturated = rows[cycle] or (0, 0, 0, 0, 0)
            event_seq, flags = events[cycle] or (0, 0)
            hit, rdata = answers[cycle]
            fields = [int(rows[cycle] is not None), hex_field(seq, 16), hex_field(row, 5),
                      hex_field(packed, 1024), hex_field(nonzero, 12), saturated,
                      int(events[cycle] is not None), hex_field(event_seq, 16),
                      hex_field(flags, 10), hit, hex_field(rdata, 32)]
            expected.write(" ".join(str(field) for field in fields) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()
    folder = pathlib.Path(arguments.out)
    folder.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(arguments.seed)
    timeline, cases = build(rng)
    rows, events, answers, summary = expected_outputs(timeline.lines, len(timeline.lines))
    write_files(folder, timeline, rows, events, answers)
    for name, start, seq in cases:
        print(f"case at cycle {start:6d} seq {seq:04x}: {name}")
    print(f"{len(timeline.lines)} cycles, {summary['events']} events with rows, "
          f"{summary['flagged']} flagged, "
          f"{summary['saturated']} saturated, {summary['rows']} rows, "
          f"{summary['cut']} cut by a reset")


if __name__ == "__main__":
    main()
