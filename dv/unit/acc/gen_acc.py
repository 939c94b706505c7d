"""Stimulus and expected hand-off of the cluster accumulator unit test."""

import argparse
import os
import random
import re

from abd_model import split
from abd_model.cluster import Cell, accumulate_parts

DEFS = os.path.join(os.path.dirname(__file__), "..", "..", "..", "rtl", "abd_ctp_defs.vh")
ROWS = 64
SEED_MARGIN = 12          # cycles from a clu event end to the seeds of the event two later
STORE_MARGIN = 48         # cycles from a clu event end to the words of the event two later


def read_fields(prefix):
    fields = {}
    for line in open(DEFS):
        match = re.match(r"`define (%s\w+) (\d+):(\d+)" % prefix, line)
        if match:
            fields[match.group(1)[len(prefix):]] = (int(match.group(2)), int(match.group(3)))
    return fields


CSUM = read_fields("ABD_CSUM_")
CELL = read_fields("ABD_CELL_")
SEED = read_fields("ABD_SEED_")


def put(value, field, layout):
    high, low = layout[field]
    assert 0 <= value < (1 << (high - low + 1)), (field, value)
    return value << low


class Event:
    def __init__(self, seeds, words, dropped=0, q_cap=False, seed_cap=False, window_cap=False):
        self.seeds = sorted(seeds)
        # (floor, cells), cells as (row, phi, layer, E, region, id[, ToA[, second id, second E]]).
        # E is the primary part's energy, and a second id of -1 marks a cell that is not shared.
        self.words = words
        self.dropped = dropped
        self.q_cap = q_cap
        self.seed_cap = seed_cap
        self.window_cap = window_cap
        assert len(self.seeds) <= 128
        for row in range(ROWS):
            assert sum(1 for seed in self.seeds if row - 7 <= seed[0] <= row) <= 32


# EVENT BUILDERS
def candidates(seeds, row):
    return [index for index, seed in enumerate(seeds) if abs(seed[0] - row) <= 3]


def make_cells(rng, seeds, pair, count, clustered=0.85, energy=None, layer=None, phi=None,
               region=None, rows=None, target=None):
    cells = []
    for _ in range(count):
        row = rows if rows is not None else min(ROWS - 1, pair + rng.randint(0, 1))
        near = candidates(seeds, row)
        index = -1
        if target is not None:
            index = target
        elif near and rng.random() < clustered:
            index = rng.choice(near)
        cells.append((row,
                      phi if phi is not None else rng.randint(0, 191),
                      layer if layer is not None else rng.randint(0, 46),
                      energy if energy is not None else rng.choice([rng.randint(1, 65535), rng.randint(1, 300)]),
                      region if region is not None else rng.randint(0, 3),
                      index))
    return cells


def sweep(rng, seeds, first, last, per_pair=1, fill=32, clustered=0.85):
    words = []
    for pair in range(first, last + 1):
        for _ in range(per_pair):
            floor = max(0, pair - rng.randint(0, 1))
            words.append((floor, make_cells(rng, seeds, pair, rng.randint(fill // 2, fill), clustered)))
    return words


def random_seeds(rng, count):
    seeds = set()
    tries = 0
    while len(seeds) < count and tries < 20000:
        tries += 1
        seed = (rng.randint(0, ROWS - 1), rng.randint(0, 191))
        trial = sorted(seeds | {seed})
        if all(sum(1 for s in trial if row - 7 <= s[0] <= row) <= 32 for row in range(ROWS)):
            seeds.add(seed)
    return sorted(seeds)


def flags(rng, event):
    event.dropped = rng.choice([0, rng.randint(1, 1 << 24)])
    event.q_cap = rng.random() < 0.3
    event.seed_cap = rng.random() < 0.3
    event.window_cap = rng.random() < 0.3
    return event


def one_cluster(rng):
    seeds = [(10, 50)]
    words = [(10, make_cells(rng, seeds, 10, 32, target=0)) for _ in range(40)]
    return flags(rng, Event(seeds, words))


def distinct_clusters(rng):
    seeds = [(10, 6 * index) for index in range(32)]
    words = []
    for _ in range(20):
        cells = make_cells(rng, seeds, 10, 32)
        cells = [(cell[0], cell[1], cell[2], cell[3], cell[4], index) for index, cell in enumerate(cells)]
        rng.shuffle(cells)
        words.append((10, cells))
    return flags(rng, Event(seeds, words))


def review_three(rng, start):
    seeds = [(start + 8 * block, 6 * index) for block in range(4) for index in range(32)]
    words = sweep(rng, seeds, max(0, start - 3), min(ROWS - 1, start + 27), per_pair=2, clustered=0.95)
    return flags(rng, Event(seeds, words))


def full_store(rng):
    seeds = [(row, 40 * index + 3) for row in range(32) for index in range(4)]
    words = sweep(rng, seeds, 0, 35, per_pair=1, clustered=0.95)
    return flags(rng, Event(seeds, words))


def sparse(rng):
    seeds = random_seeds(rng, 24)
    words = sweep(rng, seeds, 0, ROWS - 1, per_pair=1, fill=4, clustered=0.5)
    words = [word for word in words if rng.random() < 0.3]
    return flags(rng, Event(seeds, words))


def seeds_only(rng):
    return flags(rng, Event(random_seeds(rng, 10), []))


def empty(rng):
    return flags(rng, Event([], []))


def unclustered_only(rng):
    words = [(pair, make_cells(rng, [], pair, 32)) for pair in range(0, 60, 3)]
    return flags(rng, Event([], words))


def maximum(rng):
    # 6912 cells, the most an event can carry, at the largest energy and coordinates
    seeds = [(63, 188)]
    words = [(62, make_cells(rng, seeds, 62, 32, energy=65535, layer=46, phi=191, rows=63, target=0))
             for _ in range(216)]
    event = Event(seeds, words)
    event.dropped = 0
    return event


def maximum_timed(rng):
    # 8191 cells, the largest cell count, all at the largest energy and ToA
    seeds = [(63, 188)]
    words = [(62, make_cells(rng, seeds, 62, 32 if word < 255 else 31, energy=65535, layer=46, phi=191,
                             rows=63, target=0))
             for word in range(256)]
    event = Event(seeds, words)
    event.dropped = 0
    return with_times(rng, event, timed=1.0, largest=True)


def time_carry(rng):
    # A word of 32 cells at the largest energy and ToA adds just under 2^31 to E*t, so the last
    # word of clusters 0 and 2 carries out of bit 31 and that of cluster 1 does not
    seeds = [(10, 6 * index) for index in range(3)]
    words = []
    for index, count in enumerate([3, 2, 5]):
        words += [(10, make_cells(rng, seeds, 10, 32, energy=65535, target=index)) for _ in range(count)]
    return with_times(rng, Event(seeds, words), timed=1.0, largest=True)


def random_event(rng):
    seeds = random_seeds(rng, rng.choice([rng.randint(1, 40), rng.randint(60, 128)]))
    first = rng.randint(0, 4)
    words = sweep(rng, seeds, first, ROWS - 1, per_pair=rng.randint(1, 2),
                  fill=rng.choice([8, 32]), clustered=rng.random())
    return flags(rng, Event(seeds, words))


# TIMES
# A cell is timed exactly when its ToA is not 0
def with_times(rng, event, timed=None, largest=False):
    if timed is None:
        timed = rng.choice([0.0, 0.2, 0.5, 0.9, 1.0, rng.random()])
    words = []
    for floor, cells in event.words:
        stamped = []
        for cell in cells:
            toa = 0
            if rng.random() < timed:
                toa = 1023 if largest else rng.choice([rng.randint(1, 1023), 1, 1023])
            stamped.append(tuple(cell[:6]) + (toa,) + tuple(cell[7:]))
        words.append((floor, stamped))
    event.words = words
    return event


def timed_events(rng):
    events = [with_times(rng, one_cluster(rng)), with_times(rng, distinct_clusters(rng)),
              with_times(rng, review_three(rng, 4), timed=1.0), with_times(rng, full_store(rng)),
              maximum_timed(rng), with_times(rng, random_event(rng), timed=0.0),
              with_times(rng, sparse(rng)), with_times(rng, empty(rng)),
              with_times(rng, unclustered_only(rng), timed=1.0), with_times(rng, one_cluster(rng), timed=1.0),
              time_carry(rng)]
    events += [with_times(rng, random_event(rng)) for _ in range(16)]
    return events


def timed_tight_events(rng):
    events = []
    for _ in range(12):
        builder = rng.choice(["review", "full", "random", "one"])
        if builder == "review":
            events.append(review_three(rng, rng.randint(0, 36)))
        elif builder == "full":
            events.append(full_store(rng))
        elif builder == "random":
            events.append(random_event(rng))
        else:
            events.append(one_cluster(rng))
    return [with_times(rng, event) for event in events]


# SPLIT PARTS
# A shared cell carries its primary part in the record's energy and its secondary part beside it,
# as clu hands them over: s1's part first, or the whole cell to the one seed with a non-zero part
def split_cell(rng, cell, first, second, difference=None):
    row, phi, layer, energy, region = cell[:5]
    if difference is None:
        difference = rng.choice([rng.randint(-140, 140), rng.randint(-20, 20), 0, 127, 128, -127, -128])
    high, low = split.parts(energy, split.fraction(difference))
    if high and low:
        return (row, phi, layer, high, region, first, 0, second, low)
    return (row, phi, layer, energy, region, second if low else first, 0, -1, 0)


def share(rng, seeds, cells, shared=0.6):
    """Split the clustered cells that have a second candidate, with probability shared."""
    result = []
    for cell in cells:
        near = [index for index in candidates(seeds, cell[0]) if index != cell[5]]
        if cell[5] >= 0 and near and rng.random() < shared:
            result.append(split_cell(rng, cell, cell[5], rng.choice(near)))
        else:
            result.append(tuple(cell[:6]) + (0, -1, 0))
    return result


def shared_words(event):
    """Keep the words that carry a secondary part, so every cycle of the case has one."""
    event.words = [(floor, cells) for floor, cells in event.words if any(cell[7] >= 0 for cell in cells)]
    return event


def split_random(rng):
    event = random_event(rng)
    event.words = [(floor, share(rng, event.seeds, cells, rng.choice([0.3, 0.7, 1.0])))
                   for floor, cells in event.words]
    return shared_words(event)


def split_banks(rng, base):
    # Every cell of a word gives one part to each of two clusters of the window base to base + 31,
    # so every bank takes a primary and a secondary entry of one cluster. Shifts of 1 and 31 pair
    # the two ends of the window.
    seeds = [(4 * (index // 16), 6 * (index % 16)) for index in range(base)]
    row = seeds[-1][0] + 8 if seeds else 16
    seeds += [(row, 6 * index) for index in range(32)]
    words = []
    for word in range(24):
        cells = make_cells(rng, seeds, row, 32, rows=row, energy=rng.randint(512, 65535))
        shift = [1, 31, 16, rng.randint(1, 31)][word % 4]
        parts = [split_cell(rng, cell, base + index, base + (index + shift) % 32, rng.randint(-100, 100))
                 for index, cell in enumerate(cells)]
        rng.shuffle(parts)
        words.append((row, parts))
    return flags(rng, Event(seeds, words))


def split_saturate(rng):
    # Clusters 0 and 1 share 224 cells, 2 and 3 share 127, and 4 and 5 share 128
    seeds = [(10, 20), (10, 22), (10, 60), (10, 62), (10, 100), (10, 102)]
    cells = []
    for first, count in ((0, 224), (2, 127), (4, 128)):
        cells += [split_cell(rng, (10, seeds[first][1] + 1, rng.randint(0, 46), rng.randint(2, 65535),
                                   rng.randint(0, 3)), first, first + 1, 0) for _ in range(count)]
    cells += [tuple(cell) + (0, -1, 0) for cell in make_cells(rng, seeds, 10, 60, rows=10)]
    rng.shuffle(cells)
    words = [(10, cells[start:start + 32]) for start in range(0, len(cells), 32)]
    return flags(rng, Event(seeds, words))


def split_forwarding(rng):
    # Consecutive words hit clusters 0 and 1 through both sets in turn, and cluster 2 through the
    # secondary set alone while its bank is idle in the primary set
    seeds = [(10, 20), (10, 23), (11, 40)]
    words = []
    for word in range(30):
        first, second = (0, 1) if word % 2 == 0 else (1, 0)
        count = rng.randint(1, 32)
        cells = [split_cell(rng, (10, 21, rng.randint(0, 46), rng.randint(2, 65535), rng.randint(0, 3)),
                            first, second, rng.randint(-100, 100)) for _ in range(count)]
        if word % 3 == 0:
            cells[0] = split_cell(rng, (11, 38, 5, 1000, 0), 1, 2, 0)
        words.append((10, cells))
    return flags(rng, Event(seeds, words))


def split_largest(rng):
    # Parts of large cells at the largest coordinates, so both entries of a bank carry out of bit 31
    # in E*y^2, and the merges' held carries vary, so the pair sum takes two
    seeds = [(63, 188), (63, 190)]
    words = []
    for word in range(200):
        cells = [split_cell(rng, (63, 191, 46, rng.randint(40000, 65535), 2), index % 2, 1 - index % 2,
                            rng.randint(-30, 30)) for index in range(32)]
        words.append((62, cells))
    event = Event(seeds, words)
    event.dropped = 0
    return event


def plain(event):
    event.words = [(floor, [tuple(cell[:6]) + ((cell[6],) if len(cell) > 6 else (0,)) + (-1, 0)
                            for cell in cells]) for floor, cells in event.words]
    return event


def split_events(rng):
    # Events without a shared cell are interleaved with the split events
    events = [split_banks(rng, 0), plain(one_cluster(rng)), split_banks(rng, 45), split_saturate(rng),
              plain(distinct_clusters(rng)), split_forwarding(rng), split_largest(rng),
              plain(random_event(rng)), split_banks(rng, 96)]
    for _ in range(12):
        events.append(split_random(rng))
        if rng.random() < 0.4:
            events.append(plain(random_event(rng)))
    return events


def split_timed_events(rng):
    events = [with_times(rng, split_banks(rng, 13), timed=1.0), with_times(rng, split_saturate(rng)),
              with_times(rng, split_forwarding(rng), timed=0.5), with_times(rng, split_largest(rng), timed=1.0,
                                                                          largest=True),
              with_times(rng, plain(full_store(rng)))]
    events += [with_times(rng, split_random(rng)) for _ in range(8)]
    return events


# SCHEDULE
def schedule(rng, events, store_margin=STORE_MARGIN, idle=0.1):
    sed = {}
    clu = {}
    ends = []
    sed_end = -1
    clu_end = [-100, -100]
    closes = []
    for number, event in enumerate(events):
        start = max(sed_end + 1 + rng.randint(0, 3), clu_end[-2] + SEED_MARGIN)
        row_cycle = {}
        cycle = start
        next_id = 0
        for pair in range(0, ROWS, 2):
            lanes = [(index, seed) for index, seed in enumerate(event.seeds) if pair <= seed[0] <= pair + 1]
            sed[cycle] = dict(seq=number, first=next_id, seeds=[seed for _, seed in lanes],
                              end=pair == ROWS - 2, count=len(event.seeds),
                              seed_cap=event.seed_cap, window_cap=event.window_cap)
            next_id += len(lanes)
            row_cycle[pair] = row_cycle[pair + 1] = cycle
            cycle += 1
            while rng.random() < idle:
                cycle += 1
        sed_end = cycle - 1

        cycle = max(clu_end[-1] + rng.randint(0, 2), clu_end[-2] + store_margin, start + 1)
        word_cycles = []
        for floor, cells in event.words:
            pair = min(cell[0] for cell in cells) if cells else floor
            needed = row_cycle[min(ROWS - 1, pair + 5)]
            cycle = max(cycle, needed + 1)
            while rng.random() < idle:
                cycle += 1
            while cycle in clu and clu[cycle].get("word"):
                cycle += 1
            clu.setdefault(cycle, {})["word"] = (number, floor, cells)
            word_cycles.append((cycle, floor))
            cycle += 1
        end = max(cycle - (1 if word_cycles and rng.random() < 0.3 else 0), sed_end + 1)
        while "end" in clu.get(end, {}):
            end += 1
        clu.setdefault(end, {})["end"] = (number, event.dropped, event.q_cap)
        clu_end.append(end)
        closes.append((word_cycles, end))
    return sed, clu, closes


def close_cycle(event, word_cycles, end, group):
    count = len(event.seeds)
    last = min(4 * group + 3, count - 1)
    for cycle, floor in word_cycles:
        if floor > event.seeds[last][0] + 3:
            return cycle
    return end


# SLOTS AT P = 6
# Events start every 9P = 54 cycles. Offsets are counted from the cycle on which word 0 of the
# event is on the unp bus and give the cycle at the acc ports. clu releases the words held to the TC
# end S = 14 cycles after it and hands each on 10 cycles later. An event without TC words
# (T_max = 0) closes every row at word 0, and sed sends its one seed message 10 cycles later.
SLOT_CYCLES = 54
SLOT_START = 20
T_MAX = 52                      # 9P - 2
RELEASE_DELAY = 14 + 10         # TC end to the first released word at acc
EMPTY_SEEDS = 10
SEED_LAST = T_MAX + 11          # the last seed message of an event with rows open to the TC end


def late_seed_offsets(first_row):
    # Rows below the band close early, one pair per cycle, and the rest close at the TC end
    early = first_row // 2
    offsets = [11 + pair for pair in range(early)]
    return offsets + [SEED_LAST - (ROWS // 2 - 1 - pair) for pair in range(early, ROWS // 2)]


def late_event(rng, seeded, first_row=20):
    # Every word holds cells of a four-row band that stays open to the TC end, so clu stores 40
    # words, drops the rest and releases the 40 only after T_max + S. Seeds lie in the band, so every
    # cluster closes at the release end.
    seeds = []
    if seeded:
        seeds = [(first_row + 2 * (index // 16), 12 * (index % 16) + 3) for index in range(32)]
    words = []
    for word in range(40):
        floor = first_row + (1 if word >= 20 else 0)
        words.append((floor, make_cells(rng, seeds, floor, rng.randint(8, 32), clustered=0.9)))
    event = flags(rng, Event(seeds, words))
    event.q_cap = True
    event.seed_offsets = late_seed_offsets(first_row)
    event.release_offset = T_MAX + RELEASE_DELAY
    return event


def backlog_event(rng):
    # 40 words of rows 0 and 1 are held until the open row passes row 6 on TC cycle 46, while the
    # cells of rows 8 and 16 arrive in dropped words. Their 96 seeds close only at the release end,
    # so 24 groups are handed off after it.
    seeds = [(row, 6 * index) for row in (0, 8, 16) for index in range(32)]
    words = [(0, make_cells(rng, seeds, 0, 32, rows=0, clustered=0.9))]
    for _ in range(39):
        words.append((1, make_cells(rng, seeds, 1, rng.randint(16, 32), rows=1, clustered=0.9)))
    event = flags(rng, Event(seeds, words))
    event.q_cap = True
    event.seed_offsets = [SEED_LAST - (ROWS // 2 - 1 - pair) for pair in range(ROWS // 2)]
    event.release_offset = 46 + RELEASE_DELAY
    return event


def empty_slot(rng):
    event = flags(rng, Event([], []))
    event.seed_offsets = [EMPTY_SEEDS]
    event.release_offset = RELEASE_DELAY
    return event


def place_slots(events):
    sed = {}
    clu = {}
    closes = []
    clu_end = -1
    for number, event in enumerate(events):
        word0 = SLOT_START + SLOT_CYCLES * number
        next_id = 0
        last = len(event.seed_offsets) - 1
        for index, offset in enumerate(event.seed_offsets):
            rows = (0, ROWS - 1) if last == 0 else (2 * index, 2 * index + 1)
            lanes = [seed for seed in event.seeds if rows[0] <= seed[0] <= rows[1]]
            cycle = word0 + offset
            assert cycle not in sed
            sed[cycle] = dict(seq=number, first=next_id, seeds=lanes, end=index == last,
                              count=len(event.seeds), seed_cap=event.seed_cap, window_cap=event.window_cap)
            next_id += len(lanes)

        # Words leave one per cycle once releasable and after every word of the event before
        cycle = max(clu_end + 1, word0 + event.release_offset)
        word_cycles = []
        for floor, cells in event.words:
            clu.setdefault(cycle, {})["word"] = (number, floor, cells)
            word_cycles.append((cycle, floor))
            cycle += 1
        clu.setdefault(cycle, {})["end"] = (number, event.dropped, event.q_cap)
        clu_end = cycle
        closes.append((word_cycles, cycle))
    return sed, clu, closes


def late_events(rng):
    # Each late event is followed within two slots by events whose seeds arrive at their earliest
    kinds = ["late", "late", "empty", "late_seeded", "empty", "empty", "backlog", "empty", "empty",
             "late_seeded", "late_seeded", "late", "late_seeded", "empty", "empty", "backlog", "late",
             "empty", "empty"]
    events = []
    for kind in kinds:
        if kind == "late":
            events.append(late_event(rng, False))
        elif kind == "late_seeded":
            events.append(late_event(rng, True, rng.choice([8, 20, 40])))
        elif kind == "backlog":
            events.append(backlog_event(rng))
        else:
            events.append(empty_slot(rng))
    return events


# FILES
def write(out, name, events, rng, store_margin=STORE_MARGIN, idle=0.1, placed=None):
    sed, clu, closes = placed if placed else schedule(rng, events, store_margin, idle)
    last = max(list(sed) + list(clu)) + 1
    with open(os.path.join(out, name + "_stimulus.hex"), "w") as stimulus:
        for cycle in range(last):
            item = clu.get(cycle, {})
            word = item.get("word")
            end = item.get("end")
            cell_valid = 0
            clustered = 0
            cells = ["0 0 0 0 0 0"] * 32
            if word:
                slots = rng.sample(range(32), len(word[2]))
                for slot, cell in zip(slots, word[2]):
                    row, phi, layer, energy, region, index = cell[:6]
                    toa = cell[6] if len(cell) > 6 else 0
                    second, second_energy = cell[7:9] if len(cell) > 7 else (-1, 0)
                    cell_valid |= 1 << slot
                    if index >= 0:
                        clustered |= 1 << slot
                    record = (put(row, "ROW", CELL) | put(phi, "PHI", CELL) | put(layer, "LAYER", CELL) |
                              put(energy, "ENERGY", CELL) | put(rng.randint(0, 65535), "HIST", CELL) |
                              put(region, "REGION", CELL))
                    cells[slot] = "%x %x %x %x %x %x" % (record, index if index >= 0 else rng.randint(0, 127), toa,
                                                         int(second >= 0), max(second, 0), second_energy)
            seeds = sed.get(cycle)
            positions = ["0"] * 32
            seed_valid = 0
            if seeds:
                for lane, seed in enumerate(seeds["seeds"]):
                    seed_valid |= 1 << lane
                    positions[lane] = "%x" % (put(seed[0], "ROW", SEED) | put(seed[1], "PHI", SEED))
            fields = [
                1 if word else 0, word[0] if word else 0, cell_valid, clustered, word[1] if word else 0,
                1 if end else 0, end[0] if end else 0, end[1] if end else 0, int(end[2]) if end else 0,
                1 if seeds else 0, seeds["seq"] if seeds else 0, seed_valid, seeds["first"] if seeds else 0,
                int(seeds["end"]) if seeds else 0, seeds["count"] if seeds else 0,
                int(seeds["seed_cap"]) if seeds else 0, int(seeds["window_cap"]) if seeds else 0,
            ]
            stimulus.write(" ".join("%x" % value for value in fields) + " " + " ".join(cells) + " " +
                           " ".join(positions) + "\n")

    with open(os.path.join(out, name + "_expected.hex"), "w") as expected:
        for number, event in enumerate(events):
            cells = []
            parts = []
            for _, word_cells in event.words:
                for cell in word_cells:
                    row, phi, layer, energy, region, index = cell[:6]
                    toa = cell[6] if len(cell) > 6 else 0
                    second, second_energy = cell[7:9] if len(cell) > 7 else (-1, 0)
                    cells.append(Cell(slot=0, row=row, phi=phi, layer=layer, type=0, e=1,
                                      E=energy + second_energy, region=region, toa=toa, timed=toa != 0))
                    if index < 0:
                        parts.append([])
                    elif second < 0:
                        parts.append([(index, energy)])
                    else:
                        parts.append([(index, energy), (second, second_energy)])
            sums = accumulate_parts(cells, parts, len(event.seeds))
            for group in range((len(sums) + 3) // 4):
                lanes = []
                valid = 0
                for lane in range(4):
                    index = 4 * group + lane
                    value = 0
                    if index < len(sums):
                        valid |= 1 << lane
                        total = sums[index]
                        value = (put(total.E, "E", CSUM) | put(total.Ex, "EX", CSUM) | put(total.Ex2, "EX2", CSUM) |
                                 put(total.Ey, "EY", CSUM) | put(total.Ey2, "EY2", CSUM) |
                                 put(total.El, "EL", CSUM) | put(total.El2, "EL2", CSUM) |
                                 put(total.Er[0], "ER0", CSUM) | put(total.Er[1], "ER1", CSUM) |
                                 put(total.Er[2], "ER2", CSUM) | put(total.count, "COUNT", CSUM) |
                                 put(total.first, "FIRST", CSUM) | put(total.last, "LAST", CSUM) |
                                 put(total.Et, "ET", CSUM) | put(total.Ett, "ETT", CSUM) |
                                 put(total.shared, "SHARED", CSUM))
                    lanes.append(value)
                close = close_cycle(event, closes[number][0], closes[number][1], group)
                expected.write("0 %x %x %x %x %s\n" % (number, 4 * group, valid, close,
                                                      " ".join("%x" % lane for lane in lanes)))
            unclustered = sum(cell.E for cell, cell_parts in zip(cells, parts) if not cell_parts) + event.dropped
            flag_bits = (event.seed_cap << 4) | (event.window_cap << 5) | (event.q_cap << 6)
            expected.write("1 %x %x %x %x %x\n" % (number, len(sums), unclustered % (1 << 32), flag_bits,
                                                  closes[number][1]))
    print("%s: %d events, %d cycles" % (name, len(events), last))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tight-margin", type=int, default=20,
                        help="cycles from a clu event end to the words of the event two later")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    directed = [one_cluster(rng), distinct_clusters(rng), review_three(rng, 4), review_three(rng, 30),
                full_store(rng), sparse(rng), seeds_only(rng), empty(rng), unclustered_only(rng),
                maximum(rng), one_cluster(rng), review_three(rng, 0), empty(rng), full_store(rng)]
    write(args.out, "directed", directed, rng)

    tight = []
    for _ in range(12):
        builder = rng.choice(["review", "full", "random", "sparse", "empty"])
        if builder == "review":
            tight.append(review_three(rng, rng.randint(0, 36)))
        elif builder == "full":
            tight.append(full_store(rng))
        elif builder == "random":
            tight.append(random_event(rng))
        elif builder == "sparse":
            tight.append(sparse(rng))
        else:
            tight.append(empty(rng))
    write(args.out, "tight", tight, rng, store_margin=args.tight_margin)

    write(args.out, "random", [random_event(rng) for _ in range(60)], rng)

    # Timed cases draw from their own generator, so the cases above keep their stimulus
    time_rng = random.Random(args.seed * 7919 + 17)
    write(args.out, "timed", timed_events(time_rng), time_rng)
    write(args.out, "timed_tight", timed_tight_events(time_rng), time_rng, store_margin=args.tight_margin)

    # Split cases have their own generator too. Words follow each other without idle cycles, so
    # consecutive words meet on one cluster.
    split_rng = random.Random(args.seed * 104729 + 29)
    write(args.out, "split", split_events(split_rng), split_rng, idle=0.0)
    write(args.out, "split_timed", split_timed_events(split_rng), split_rng, store_margin=args.tight_margin)

    # Events at P = 6 whose release ends as late as the storage cap allows
    late_rng = random.Random(args.seed * 7877 + 41)
    events = late_events(late_rng)
    write(args.out, "late", events, late_rng, placed=place_slots(events))


if __name__ == "__main__":
    main()
