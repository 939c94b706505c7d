#!/usr/bin/env python3

import argparse
import os
import random

from abd_model import split
from abd_model.cluster import (Cell, TcCycle, assign, assign_eight, assign_parts, close_cycles,
                               nearest_two, release, release_events, DEADLINE, SEED_DELAY,
                               SEEDS_MAX, SEED_WINDOW)
from abd_model.config import LAYERS, ROWS, PHI_BINS


S = SEED_DELAY
OUT_DELAY = 10         # release cycle to m_clu, the documented pipeline delay
CELLS = 32
DRAIN = 300
RESET_CYCLES = 4
AFTER_RESET_SEQ = 0x8000
R2_RESET = 8
TOA_WIDTH = 10
TIMED_SLOTS = 24       # cells of lanes 0 to 11, the record lanes of a time-mode event
TIME_GAP = 40          # cycles between the last event before time mode and the first bank change
SPLIT_GAP = 40         # cycles between the last event of a split setting and the next bank change
WEIGHT_MAX = 352       # G of the largest smoothed value
SPLIT_LAYER = 18       # R2 of 18 in both banks

# BUS LAYOUTS (most significant field first)
UNP_FIELDS = [("valid", 1), ("seq", 16), ("epoch", 1), ("tc", 1), ("tc_end", 1),
              ("open_row", 7), ("open_next", 7), ("pair", 6), ("cell_valid", 32),
              ("cells", 32 * 54), ("time_mode", 2), ("split_mode", 2), ("period", 5),
              ("toa", 32 * TOA_WIDTH)]
SED_FIELDS = [("valid", 1), ("seq", 16), ("seed_valid", 32), ("seed_pos", 32 * 14),
              ("seed_weight", 32 * 9), ("first_id", 8), ("rows_done", 7), ("event_end", 1), ("seed_count", 8),
              ("seed_cap", 1), ("window_cap", 1)]
WORD_FIELDS = [("cycle", 32), ("seq", 16), ("floor", 7), ("cell_valid", 32), ("cells", 32 * 54),
               ("clustered", 32), ("ids", 32 * 7), ("toa", 32 * TOA_WIDTH), ("shared", 32),
               ("second_ids", 32 * 7), ("second_energy", 32 * 16)]
END_FIELDS = [("cycle", 32), ("seq", 16), ("dropped", 32), ("q_cap", 1), ("epoch", 1),
              ("cells", 16), ("seed_count", 8)]
SEED_FIELDS = [("seq", 16), ("id", 7), ("pos", 14)]
EVENT_FIELDS = [("seq", 16), ("epoch", 1), ("seed_count", 8)]


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), (name, value)
        word = (word << width) | value
    return word


def hex_line(fields, values):
    width = sum(w for _, w in fields)
    return "%0*x" % ((width + 3) // 4, pack(fields, values))


def cell_bits(cell):
    return (cell.row | (cell.phi << 6) | (cell.layer << 14) | (cell.E << 20) | (cell.H << 36)
            | (cell.region << 52))


def toa_bits(cells):
    bits = 0
    for cell in cells:
        bits |= getattr(cell, "toa", 0) << (TOA_WIDTH * cell.slot)
    return bits


class Event:
    def __init__(self, p, epoch, tc_cycles, t_max, seeds, sed_mode, gap=0, timed=False):
        self.p = p
        self.period = p     # P of the epoch's bank as clu reads it on the event's words
        self.epoch = epoch
        self.tc_cycles = tc_cycles
        self.t_max = t_max
        self.seeds = seeds
        self.sed_mode = sed_mode
        self.gap = gap
        self.timed = timed
        self.split = False
        self.weights = None
        self.seq = 0
        self.start = 0


# CELLS AND ROWS
def make_cell(rng, slot, row, phi=None, layer=None):
    phi = rng.randrange(PHI_BINS) if phi is None else phi
    layer = rng.randrange(LAYERS) if layer is None else layer
    energy = rng.choice([rng.randrange(1, 64), rng.randrange(1, 1 << 16), (1 << 16) - 1])
    return Cell(slot=slot, row=row, phi=min(max(phi, 0), PHI_BINS - 1), layer=layer, type=0, e=1,
                E=energy, H=rng.randrange(1 << 16), region=rng.randrange(4))


def word_cells(rng, pair, count, seeds, focus=0.7):
    """count cells in rows pair and pair + 1, many of them near seeds of those rows."""
    slots = sorted(rng.sample(range(CELLS), count))
    rows = [pair] if pair == ROWS - 1 else [pair, pair + 1]
    near = [seed for seed in seeds if pair - 3 <= seed[0] <= pair + 4]
    cells = []
    for slot in slots:
        row = rng.choice(rows)
        phi = None
        if near and rng.random() < focus:
            phi = rng.choice(near)[1] + rng.randint(-3, 3)
        cells.append(make_cell(rng, slot, row, phi))
    return cells


def row_schedule(rng, t_max, advance=0.5, stall_row=None):
    """(open_before, open_after, pair) of TC words 1 to t_max, following the row vote rules."""
    schedule = []
    open_row = 0
    for k in range(1, t_max + 1):
        if stall_row is not None and open_row >= stall_row:
            pair = open_row
            after = open_row
        else:
            pair = min(open_row + (1 if rng.random() < advance else 0), ROWS - 1)
            top = min(pair + 1, ROWS - 1)
            after = open_row if rng.random() > advance else rng.randint(open_row, top)
        if k == t_max:
            after = ROWS
        schedule.append((open_row, after, pair))
        open_row = min(after, ROWS - 1)
    return schedule


def make_seeds(rng, count, rows_used=ROWS):
    """Random seeds in raster order under the 128 and 32-in-8-rows caps."""
    bins = sorted({(rng.randrange(rows_used), rng.randrange(PHI_BINS)) for _ in range(count)})
    return cap_seeds(bins)


def cap_seeds(bins):
    kept = []
    per_row = [0] * ROWS
    for row, phi in sorted(bins):
        if len(kept) >= SEEDS_MAX or sum(per_row[max(0, row - 7):row + 1]) >= SEED_WINDOW:
            continue
        kept.append((row, phi))
        per_row[row] += 1
    return kept


def build_event(rng, p, schedule, seeds, density, epoch=0, sed_mode="latest", gap=0, focus=0.7):
    cycles = []
    for k, (before, after, pair) in enumerate(schedule, start=1):
        count = density(k, pair) if callable(density) else density
        cells = word_cells(rng, pair, count, seeds, focus) if count else []
        cycles.append(TcCycle(k, before, after, pair, cells))
    return Event(p, epoch, cycles, len(schedule), seeds, sed_mode, gap)


# DIRECTED EVENTS
def one_row_per_word(t_max):
    schedule = [(k, k + 1, k) for k in range(t_max - 1)]
    return schedule + [(t_max - 1, ROWS, t_max - 1)]


def stalled_event(rng):
    """Full words that never leave row 0 until the TC end, which reaches the Q cap."""
    schedule = [(0, 0, 0)] * 51 + [(0, ROWS, 0)]
    return build_event(rng, 6, schedule, make_seeds(rng, 40, 8), CELLS, epoch=0)


def directed_events(rng):
    events = []

    # Equidistant seeds: the lower ID wins, in a row and diagonally
    seeds = [(10, 50), (10, 54), (11, 80), (13, 82)]
    schedule = one_row_per_word(40)
    event = build_event(rng, 6, schedule, seeds, 0, epoch=1)
    for cycle in event.tc_cycles:
        if cycle.pair in (9, 10) and not cycle.cells:
            cycle.cells = [make_cell(rng, 3, 10, 52, 18), make_cell(rng, 17, 10, 52, 40)]
        if cycle.pair in (11, 12) and len(cycle.cells) < 2:
            cycle.cells = [make_cell(rng, 5, 12, 81, 18), make_cell(rng, 30, 12, 81, 5)]
    events.append(event)

    # Eleven seeds within reach of one cell, the nearest having the highest ID
    centre = (20, 100)
    around = [(17, 99), (17, 101), (18, 98), (18, 100), (18, 102), (19, 97), (19, 103),
              (20, 97), (20, 103), (21, 99)]
    seeds = cap_seeds(around + [(21, 101)])
    schedule = one_row_per_word(52)
    event = build_event(rng, 6, schedule, seeds, 0, epoch=1)
    placed = 0
    for cycle in event.tc_cycles:
        if cycle.pair <= centre[0] <= cycle.pair + 1 and placed < 3:
            cycle.cells = [make_cell(rng, 7 + placed, centre[0], centre[1] + placed, 18)]
            placed += 1
    events.append(event)

    # Rows advancing two per word; the only candidate seed lies three rows ahead
    schedule = []
    open_row = 0
    for k in range(1, 33):
        pair = open_row + 1
        after = min(open_row + 2, ROWS - 1) if k < 32 else ROWS
        schedule.append((open_row, after, pair))
        open_row = min(after, ROWS - 1)
    seeds = [(14, 60), (30, 120), (44, 20)]
    event = build_event(rng, 6, schedule, seeds, 0, epoch=1)
    for cycle in event.tc_cycles:
        if cycle.pair == 11:
            cycle.cells = [make_cell(rng, 0, 11, 60, 18), make_cell(rng, 31, 11, 61, 18)]
        if cycle.pair in (26, 27):
            cycle.cells = [make_cell(rng, 12, 27, 120, 18)]
        if cycle.pair in (40, 41):
            cycle.cells = [make_cell(rng, 9, 41, 20, 18)]
    events.append(event)

    # Dense last rows reach the Q cap, then a fast event overlaps the residual
    def dense(k, pair):
        return CELLS if pair >= 58 else 4
    schedule = []
    open_row = 0
    for k in range(1, 107):
        if open_row < 58:
            pair = open_row + 1
            after = min(open_row + 2, 58)
        else:
            pair, after = 58, 58
        if k == 106:
            after = ROWS
        schedule.append((open_row, after, pair))
        open_row = min(after, ROWS - 1)
    seeds = make_seeds(rng, 80)
    events.append(build_event(rng, 12, schedule, seeds, dense, epoch=0))
    schedule = row_schedule(rng, 52, advance=0.9)
    events.append(build_event(rng, 6, schedule, make_seeds(rng, 60), 12, epoch=0))
    events.append(build_event(rng, 6, schedule, make_seeds(rng, 80), dense, epoch=1))
    events.append(stalled_event(rng))

    # Full occupancy at P = 6, 12 and 24
    for p in (6, 12, 24):
        t_max = 9 * p - 2
        schedule = row_schedule(rng, t_max, advance=min(1.0, 80.0 / t_max))
        events.append(build_event(rng, p, schedule, make_seeds(rng, 300), CELLS,
                                  epoch=p % 2, sed_mode="latest"))

    # Empty event, and an event whose TC section ends at word 0
    events.append(build_event(rng, 6, row_schedule(rng, 20), [], 0))
    events.append(Event(6, 0, [], 0, [], "latest"))
    return events


def random_events(rng, count):
    events = []
    for _ in range(count):
        p = rng.choice([6, 6, 6, 8, 12, 24])
        t_max = rng.choice([rng.randrange(1, 9 * p - 1), 9 * p - 2, rng.randrange(1, 12)])
        advance = rng.choice([0.2, 0.5, 0.8, 1.0])
        stall = rng.choice([None, None, rng.randrange(40, 64)])
        schedule = row_schedule(rng, t_max, advance, stall)
        # A short event has few cells and so few local maxima
        seeds = make_seeds(rng, min(rng.choice([0, 10, 60, 200, 400]), 8 * t_max))
        fill = rng.choice([0, 1, 8, 20, 32])
        density = (lambda k, pair, fill=fill: rng.randint(0, fill))
        mode = rng.choice(["latest", "early"])
        gap = rng.choice([0, 0, 0, 1, 9, 40])
        events.append(build_event(rng, p, schedule, seeds, density, epoch=rng.randrange(2),
                                  sed_mode=mode, gap=gap, focus=rng.choice([0.3, 0.8, 1.0])))
    return events


# TIME MODE
def make_toa(rng):
    return rng.choice([0, 1, (1 << TOA_WIDTH) - 1, rng.randrange(1, 1 << TOA_WIDTH),
                       rng.randrange(1, 1 << TOA_WIDTH)])


def timed_cells(rng, pair, count, seeds, focus=0.7):
    """Cells of the record lanes of a time-mode word, each with a ToA or none."""
    cells = []
    slots = sorted(rng.sample(range(TIMED_SLOTS), min(count, TIMED_SLOTS)))
    rows = [pair] if pair == ROWS - 1 else [pair, pair + 1]
    near = [seed for seed in seeds if pair - 3 <= seed[0] <= pair + 4]
    for slot in slots:
        base = make_cell(rng, slot, rng.choice(rows),
                         rng.choice(near)[1] + rng.randint(-3, 3)
                         if near and rng.random() < focus else None)
        base.toa = make_toa(rng)
        cells.append(base)
    return cells


def build_time_event(rng, p, schedule, seeds, density, epoch, timed, gap=0, focus=0.7):
    """An event of a time-mode epoch when timed, else an event with TIME_MODE clear."""
    if not timed:
        event = build_event(rng, p, schedule, seeds, density, epoch=epoch, gap=gap, focus=focus)
        return event
    cycles = []
    for k, (before, after, pair) in enumerate(schedule, start=1):
        count = density(k, pair) if callable(density) else density
        cells = timed_cells(rng, pair, count, seeds, focus) if count else []
        cycles.append(TcCycle(k, before, after, pair, cells))
    return Event(p, epoch, cycles, len(schedule), seeds, "latest", gap, timed=True)


def dense_tail(t_max, ahead_to):
    """Rows advancing two per word up to a row where the event stalls, so its tail waits."""
    schedule = []
    open_row = 0
    for k in range(1, t_max + 1):
        if open_row < ahead_to:
            pair = open_row + 1
            after = min(open_row + 2, ahead_to)
        else:
            pair, after = ahead_to, ahead_to
        if k == t_max:
            after = ROWS
        schedule.append((open_row, after, pair))
        open_row = min(after, ROWS - 1)
    return schedule


def time_phase_events(rng):
    """Events of the two epochs with bank 0 clear and bank 1 in time mode.

    Both layouts sit in the FIFO together whenever an event of the other epoch follows a residual.
    """
    events = []

    # Full time-mode words, then full words with TIME_MODE clear behind their residual
    t_max = 9 * 6 - 2
    schedule = row_schedule(rng, t_max, advance=min(1.0, 80.0 / t_max))
    events.append(build_time_event(rng, 6, schedule, make_seeds(rng, 300), CELLS, 1, True))
    schedule = row_schedule(rng, t_max, advance=min(1.0, 80.0 / t_max))
    events.append(build_time_event(rng, 6, schedule, make_seeds(rng, 300), CELLS, 0, False))

    # The Q cap in time mode, then an event with TIME_MODE clear arriving on its residual
    schedule = [(0, 0, 0)] * 51 + [(0, ROWS, 0)]
    events.append(build_time_event(rng, 6, schedule, make_seeds(rng, 40, 8), CELLS, 1, True))
    schedule = row_schedule(rng, t_max, advance=0.9)
    events.append(build_time_event(rng, 6, schedule, make_seeds(rng, 60), 12, 0, False))

    # The Q cap with TIME_MODE clear, then a time-mode event on its residual
    events.append(build_time_event(rng, 12, dense_tail(106, 58), make_seeds(rng, 80),
                                   lambda k, pair: CELLS if pair >= 58 else 4, 0, False))
    schedule = row_schedule(rng, t_max, advance=0.9)
    events.append(build_time_event(rng, 6, schedule, make_seeds(rng, 80), 20, 1, True))

    for _ in range(10):
        p = rng.choice([6, 6, 8, 12])
        t_max = rng.choice([rng.randrange(1, 9 * p - 1), 9 * p - 2])
        schedule = row_schedule(rng, t_max, rng.choice([0.2, 0.5, 0.8, 1.0]),
                                rng.choice([None, rng.randrange(40, 64)]))
        seeds = make_seeds(rng, min(rng.choice([10, 60, 200]), 8 * t_max))
        fill = rng.choice([1, 8, 24, 32])
        epoch = rng.randrange(2)
        events.append(build_time_event(rng, p, schedule, seeds,
                                       lambda k, pair, fill=fill: rng.randint(0, fill), epoch,
                                       epoch == 1, gap=rng.choice([0, 0, 3]),
                                       focus=rng.choice([0.3, 0.8, 1.0])))
    return events


def commit_events(rng):
    """Commits that set and then clear time mode while the old epoch's tail is in the FIFO.

    Returns the events and the bank changes as (when, index, bank, value): "after" is the cycle
    after event index has left clu, "before" the cycle before it arrives.
    """
    def tail_event(p, epoch, timed):
        t_max = 9 * p - 2
        ahead_to = min(58, t_max // 2 + 4)
        return build_time_event(rng, p, dense_tail(t_max, ahead_to),
                                make_seeds(rng, 80),
                                lambda k, pair: CELLS if pair >= ahead_to else 4, epoch, timed)

    def plain_event(p, epoch, timed):
        t_max = 9 * p - 2
        schedule = row_schedule(rng, t_max, advance=0.8)
        return build_time_event(rng, p, schedule, make_seeds(rng, 100), 16, epoch, timed)

    # Epoch 0 in bank 0 clear, commit to epoch 1 in time mode
    events = [plain_event(6, 0, False), tail_event(12, 0, False)]
    events += [tail_event(6, 1, True), tail_event(6, 1, True)]
    # Bank 0 takes the active values after epoch 0 has left, then is written clear for the commit
    changes = [("after", 1, 0, 1), ("before", 4, 0, 0)]
    # Commit back to epoch 0, clear, with the time-mode tail in the FIFO
    events += [tail_event(6, 0, False), plain_event(6, 0, False)]
    changes += [("after", 3, 1, 0)]
    # Bank 1 written to time mode, and a commit to epoch 1
    events += [plain_event(6, 1, True), tail_event(12, 1, True), plain_event(6, 1, True)]
    changes += [("before", 6, 1, 1)]
    return events, changes


# SPLIT MODE
# A directed group is one cell position with its two seeds, given as offsets (drow, dphi) from the
# cell. Groups lie in bands of rows 8 apart, at most 8 groups to a band, so no 8 consecutive rows
# hold more than 32 seeds and no seed of one group reaches the cell of another.
SQUARE_OFFSETS = {0: [(0, 0)], 1: [(0, 1), (0, -1)], 2: [(1, 1), (1, -1)], 4: [(0, 2), (0, -2)],
                  5: [(1, 2), (1, -2)], 8: [(2, 2), (2, -2)], 9: [(0, 3), (0, -3)],
                  10: [(1, 3), (1, -3)], 13: [(2, 3), (2, -3)], 18: [(3, 3), (3, -3)]}
BAND_ROWS = [4, 12, 20, 28, 36, 44, 52]
BAND_GROUPS = 8


def random_weight(rng):
    return rng.choice([0, WEIGHT_MAX, rng.randrange(WEIGHT_MAX + 1), rng.randrange(150, 220),
                       rng.randrange(150, 220)])


def split_cell(rng, slot, row, phi, energy):
    cell = make_cell(rng, slot, row, phi, SPLIT_LAYER)
    cell.E = energy
    return cell


def group_event(rng, groups, epoch):
    """An event of directed groups: (offset 1, weight 1, offset 2, weight 2, energies) each."""
    assert len(groups) <= len(BAND_ROWS) * BAND_GROUPS
    seeds = {}
    cells = {}
    for number, (offset1, weight1, offset2, weight2, energies) in enumerate(groups):
        row = BAND_ROWS[number // BAND_GROUPS]
        phi = 8 + 22 * (number % BAND_GROUPS)
        for (drow, dphi), weight in ((offset1, weight1), (offset2, weight2)):
            position = (row - drow, phi - dphi)
            assert position not in seeds
            seeds[position] = weight
        cells.setdefault(row, []).extend((row, phi, energy) for energy in energies)
    # A band's cells fill the word of pair row and then the word of pair row - 1
    for row in list(cells):
        placed = cells.pop(row)
        cells.setdefault(row, []).extend(placed[:CELLS])
        cells.setdefault(row - 1, []).extend(placed[CELLS:])
        assert len(cells[row - 1]) <= CELLS
    ordered = sorted(seeds)
    assert cap_seeds(ordered) == ordered
    schedule = one_row_per_word(60)
    event = build_event(rng, 8, schedule, ordered, 0, epoch=epoch)
    for cycle in event.tc_cycles:
        placed = cells.get(cycle.pair, [])
        slots = rng.sample(range(CELLS), len(placed))
        cycle.cells = [split_cell(rng, slot, row, phi, energy)
                       for slot, (row, phi, energy) in zip(slots, placed)]
    event.split = True
    event.weights = [seeds[position] for position in ordered]
    return event


def distance_pair_events(rng):
    """Every pair of squared distances (d1, d2), d1 <= d2, that two distinct seeds can take."""
    values = sorted(SQUARE_OFFSETS)
    groups = []
    for d1 in values:
        for d2 in values:
            if d2 < d1 or (d1 == d2 and len(SQUARE_OFFSETS[d1]) < 2):
                continue
            offset1 = SQUARE_OFFSETS[d1][0]
            offset2 = SQUARE_OFFSETS[d2][1 if d1 == d2 else 0]
            energies = [rng.randrange(1, 1 << 16), rng.randrange(1, 64)]
            groups.append((offset1, random_weight(rng), offset2, random_weight(rng), energies))
    half = len(groups) // 2
    return [group_event(rng, groups[:half], 0), group_event(rng, groups[half:], 1)]


def difference_events(rng, atten_banks):
    """Cells at chosen D, at the extreme weights, and at the small energies that give a part 0."""
    atten = atten_banks[0]
    near, far = (0, 1), (1, 1)             # d1 = 1, d2 = 2
    extra = atten[2] - atten[1]            # D = G1 - G2 + extra
    energies = [65535, 1, 0, 2, 255, 40000]
    groups = []
    for target in (-128, -127, -1, 0, 1, 127, 128, -300, 300):
        weight2 = 176 - target // 2
        weight1 = weight2 + target - extra
        assert 0 <= weight1 <= WEIGHT_MAX
        assert split.difference(weight1, 1, weight2, 2, atten) == target
        groups.append((near, weight1, far, weight2, energies))
    # Equidistant seeds of equal weight split in halves, the odd unit to the lower ID
    groups.append(((0, 1), 200, (0, -1), 200, [65535, 1, 3, 0, 1001]))
    # Equal attenuated weights at unequal distances
    groups.append(((0, 0), 100 + atten[0], (2, 2), 100 + atten[8], [7, 65535]))
    # G of 0 and the top G, either way round
    groups.append((near, 0, far, WEIGHT_MAX, energies))
    groups.append((near, WEIGHT_MAX, far, 0, energies))
    groups.append((near, 0, far, 0, energies))
    groups.append((near, WEIGHT_MAX, far, WEIGHT_MAX, energies))
    # One unit that rounds to s2 alone, and one that rounds to s1 alone
    for target in (-20, 20, -60, 60):
        groups.append((near, 150 + target - extra, far, 150, [1, 2, 3]))
    return [group_event(rng, groups, 0)]


def window_end_event(rng):
    """32 seeds in rows 17 to 24, the window of pair 20, with cells at both of its ends.

    More than eight seeds also reach one cell of the next word.
    """
    seeds = [(17, 10), (17, 11), (24, 150), (24, 151)]
    for row in range(17, 25):
        for phi in (40, 70, 100, 125):
            if len(seeds) < 32 and (row, phi) not in seeds:
                seeds.append((row, phi))
    ordered = sorted(seeds)
    assert len(ordered) == 32 and cap_seeds(ordered) == ordered
    weights = [random_weight(rng) for _ in ordered]
    schedule = one_row_per_word(40)
    event = build_event(rng, 6, schedule, ordered, 0, epoch=1)
    for cycle in event.tc_cycles:
        if cycle.pair == 20:
            cycle.cells = [split_cell(rng, 0, 20, 10, 5000), split_cell(rng, 1, 20, 11, 77),
                           split_cell(rng, 30, 21, 151, 60000), split_cell(rng, 31, 21, 150, 9)]
    event.split = True
    event.weights = weights

    # Eleven seeds within reach of one cell
    centre = (20, 100)
    around = [(17, 99), (17, 101), (18, 98), (18, 100), (18, 102), (19, 97), (19, 103),
              (20, 97), (20, 103), (21, 99), (21, 101)]
    crowd = build_event(rng, 6, one_row_per_word(52), cap_seeds(around), 0, epoch=0)
    for cycle in crowd.tc_cycles:
        if cycle.pair == centre[0]:
            cycle.cells = [split_cell(rng, 4, 20, 100, 30000), split_cell(rng, 5, 20, 100, 3),
                           split_cell(rng, 6, 20, 101, 12345)]
    crowd.split = True
    crowd.weights = [170 + 3 * index for index in range(len(crowd.seeds))]
    return [event, crowd]


def random_split_events(rng, count, epochs, split_of_epoch):
    events = []
    for number in range(count):
        p = rng.choice([6, 6, 8, 12])
        t_max = rng.choice([rng.randrange(8, 9 * p - 1), 9 * p - 2])
        schedule = row_schedule(rng, t_max, rng.choice([0.3, 0.6, 1.0]))
        seeds = make_seeds(rng, min(rng.choice([60, 200, 400]), 8 * t_max))
        fill = rng.choice([8, 20, 32])
        epoch = epochs[number % len(epochs)]
        event = build_event(rng, p, schedule, seeds, lambda k, pair, fill=fill: rng.randint(0, fill),
                            epoch=epoch, focus=rng.choice([0.8, 1.0]))
        event.split = split_of_epoch[epoch]
        event.weights = [random_weight(rng) for _ in seeds]
        events.append(event)
    return events


def split_groups(rng, atten_banks):
    """Groups of events whose bank split modes hold while the group is in clu.

    In the first group bank 0 is in split mode and bank 1 not, and the epochs alternate; in the
    second both banks are, with different attenuation tables.
    """
    first = distance_pair_events(rng) + difference_events(rng, atten_banks)
    first[1].split = False
    first += random_split_events(rng, 6, [0, 1], {0: True, 1: False})
    second = window_end_event(rng) + distance_pair_events(rng)
    second += random_split_events(rng, 8, [1, 0], {0: True, 1: True})
    return [(first, (1, 0)), (second, (1, 1))]


def check_split(events, atten_banks):
    """The split events reach what they claim, according to the model."""
    pairs = set()
    differences = set()
    kinds = set()
    window_ends = set()
    for event in events:
        if not event.split:
            continue

        class Bank:
            r2 = [SPLIT_LAYER if layer == SPLIT_LAYER else 0 for layer in range(LAYERS)]
            split_atten = atten_banks[event.epoch]
        words, _ = release(event.tc_cycles)
        for word in words:
            window = [index for index, (row, _) in enumerate(event.seeds)
                      if word.pair - 3 <= row <= word.pair + 4]
            for cell in word.cells:
                if cell.layer != SPLIT_LAYER:
                    continue
                nearest = nearest_two(cell, window, event.seeds, Bank)
                if len(nearest) < 2:
                    continue
                (d1, s1), (d2, s2) = nearest
                pairs.add((d1, d2))
                d = split.difference(event.weights[s1], d1, event.weights[s2], d2,
                                     Bank.split_atten)
                differences.add(d)
                e1, e2 = split.parts(cell.E, split.fraction(d))
                kinds.add("zero energy" if cell.E == 0 else
                          "to s2" if e1 == 0 else "to s1" if e2 == 0 else "shared")
                if d <= -128 and cell.E:
                    kinds.add("f = 0")
                if s1 == 0 and s2 == 1 and window[0] == 0:
                    window_ends.add("low")
                if s1 - window[0] == 31:
                    window_ends.add("high")
    possible = [d for d in SQUARE_OFFSETS]
    for d1 in possible:
        for d2 in possible:
            if d1 <= d2 and (d1, d2) != (0, 0):
                assert (d1, d2) in pairs, (d1, d2)
    assert {-128, -127, 0, 127, 128} <= differences
    assert {"zero energy", "to s2", "to s1", "shared", "f = 0"} <= kinds, kinds
    assert window_ends == {"low", "high"}, window_ends


# SEED STREAM
def sed_cycles(rng, event, not_before):
    """Per-cycle sed bus values of one event; the latest times the contract allows or earlier."""
    close = close_cycles(event.tc_cycles)
    start = event.start

    def closed_at(row):
        return close[row] if row < ROWS else event.t_max

    end_cycle = start + event.t_max + S - 1
    latest = [start + closed_at(row + 2) + S - 1 for row, _ in event.seeds]
    deadlines = []
    for deadline in latest:
        if event.sed_mode == "early":
            deadline -= rng.randrange(0, 12)
        deadlines.append(max(deadline, not_before))
    if event.sed_mode == "early":
        end_cycle -= rng.randrange(0, 4)
    end_cycle = max([end_cycle, not_before] + deadlines)

    # Pack backwards so that each cycle carries at most 32 seeds, in ID order
    at = [0] * len(event.seeds)
    per_cycle = {}
    limit = end_cycle
    for index in range(len(event.seeds) - 1, -1, -1):
        cycle = min(deadlines[index], limit)
        while per_cycle.get(cycle, 0) >= SEED_WINDOW:
            cycle -= 1
        at[index] = cycle
        per_cycle[cycle] = per_cycle.get(cycle, 0) + 1
        limit = cycle
    # Seeds crowded against the previous stream move forward again, within the contract
    if at and at[0] < not_before:
        per_cycle = {}
        floor = not_before
        for index in range(len(event.seeds)):
            cycle = max(at[index], floor)
            while per_cycle.get(cycle, 0) >= SEED_WINDOW:
                cycle += 1
            assert cycle <= latest[index], "seed stream cannot meet its deadline"
            at[index] = cycle
            per_cycle[cycle] = per_cycle.get(cycle, 0) + 1
            floor = cycle
    first = min([end_cycle, not_before] + at)

    rows_deadline = [start + closed_at(x) + S - 1 for x in range(ROWS + 2)]
    lines = {}
    for cycle in range(first, end_cycle + 1):
        ids = [i for i in range(len(event.seeds)) if at[i] == cycle]
        done = max([0] + [x - 1 for x in range(ROWS + 2) if rows_deadline[x] <= cycle])
        values = {"valid": 1, "seq": event.seq, "rows_done": min(done, ROWS),
                  "first_id": ids[0] if ids else 0}
        mask = 0
        pos = 0
        weight = 0
        for lane, index in enumerate(ids):
            mask |= 1 << lane
            row, phi = event.seeds[index]
            pos |= ((row << 8) | phi) << (14 * lane)
            weight |= event.weights[index] << (9 * lane)
        values["seed_valid"] = mask
        values["seed_pos"] = pos
        values["seed_weight"] = weight
        if cycle == end_cycle:
            values["event_end"] = 1
            values["rows_done"] = ROWS
            values["seed_count"] = len(event.seeds)
        lines[cycle] = values
    return lines, end_cycle


# EXPECTED RESULTS
def expect(events, r2_banks, atten_banks=None):
    stream = []
    per_event = []
    for event in events:
        words, q_cap = release(event.tc_cycles)
        per_event.append((words, q_cap))
        stream.append((event.start, words, event.seeds, event.t_max, event.period))
    releases = release_events(stream)

    out_words = []
    out_ends = []
    previous_end = None
    for event, (words, q_cap), released in zip(events, per_event, releases):
        sent = [c for c in released.cycles if c is not None]
        end = event.start + event.t_max + S
        if released.discard is not None:
            # The end takes the place of the first discarded word. The previous event has ended
            # by its own E + K + 1, before this event's E, so the two ends never meet.
            end = released.discard
            q_cap = True
            assert previous_end is None or end > previous_end
        elif sent:
            end = max(end, sent[-1] + 1)
        if sent:
            # A word never leaves before the previous event has ended
            assert previous_end is None or sent[0] >= previous_end, "three events in the FIFO"
        if previous_end is not None:
            end = max(end, previous_end + 1)
        previous_end = end

        class Bank:
            r2 = r2_banks[event.epoch]
            split_mode = int(event.split)
            split_atten = (atten_banks or [split.default_atten()] * 2)[event.epoch]
        dropped = 0
        stored_cells = 0
        for word, at in zip(words, released.cycles):
            # Cells not stored and cells discarded by the deadline count as dropped energy
            if at is None:
                dropped += sum(cell.E for cell in word.cells)
                continue
            ids = assign(word.cells, word.pair, event.seeds, Bank)
            assert ids == assign_eight(word.cells, word.pair, event.seeds, Bank)
            parts = assign_parts(word.cells, word.pair, event.seeds, event.weights, Bank)
            stored_cells += len(word.cells)
            mask = cells = clustered = id_bits = 0
            shared = second_ids = second_energy = 0
            for cell, index, cell_parts in zip(word.cells, ids, parts):
                mask |= 1 << cell.slot
                # The primary part's energy takes the cell's energy field
                energy = cell_parts[0][1] if cell_parts else cell.E
                primary = Cell(**{**cell.__dict__, "E": energy})
                cells |= cell_bits(primary) << (54 * cell.slot)
                if index >= 0:
                    assert event.split or cell_parts == [(index, cell.E)]
                    clustered |= 1 << cell.slot
                    id_bits |= cell_parts[0][0] << (7 * cell.slot)
                if len(cell_parts) == 2:
                    shared |= 1 << cell.slot
                    second_ids |= cell_parts[1][0] << (7 * cell.slot)
                    second_energy |= cell_parts[1][1] << (16 * cell.slot)
            # A released cell keeps its ToA only in a time-mode event
            toa = toa_bits(word.cells) if event.timed else 0
            out_words.append({"cycle": at + OUT_DELAY, "seq": event.seq, "floor": word.floor,
                              "cell_valid": mask, "cells": cells, "clustered": clustered,
                              "ids": id_bits, "toa": toa, "shared": shared,
                              "second_ids": second_ids, "second_energy": second_energy})
        out_ends.append({"cycle": end + OUT_DELAY, "seq": event.seq, "dropped": dropped,
                         "q_cap": int(q_cap), "epoch": event.epoch, "cells": stored_cells,
                         "seed_count": len(event.seeds)})
    return out_words, out_ends


# RELEASE DEADLINE
def capped_event(rng, p, extra_seeds):
    """T_max = 9P - 2, stalled from mid-event on a row whose 32 seeds no floor closes, so the Q cap
    fills the FIFO, the release runs from T_max + S and the deadline discards the last words."""
    t_max = 9 * p - 2
    ahead_to = min(58, t_max // 2 - 4)
    band = [(row, 8 + 23 * index) for row in range(ahead_to - 3, ahead_to + 5)
            for index in range(4)]
    low = [(rng.randrange(max(1, ahead_to - 10)), rng.randrange(PHI_BINS))
           for _ in range(extra_seeds)]
    seeds = cap_seeds(low + band)
    event = build_event(rng, p, dense_tail(t_max, ahead_to), seeds,
                        lambda k, pair: CELLS if pair >= ahead_to else 4, epoch=p % 2)
    event.gap = 40
    return event


def deadline_events(rng):
    """Discards at P = 6 and 12, and the events that follow each discard at once.

    A fast event takes the cycle after the first discard. The second capped event is followed
    with no gap by a third, whose first words wait behind its residual and which is discarded
    in turn, and then by a short event with many seeds. The last capped event, at P = 12, is
    followed by a short event with few seeds. Both short events are released after their
    T_max + S and before their E.
    """
    events = []
    events.append(capped_event(rng, 6, 60))
    events.append(build_event(rng, 6, row_schedule(rng, 52, advance=0.9), make_seeds(rng, 40), 12,
                              epoch=1))
    events.append(capped_event(rng, 6, 90))
    behind = capped_event(rng, 6, 70)
    behind.gap = 0
    events.append(behind)
    events.append(build_event(rng, 6, row_schedule(rng, 3, advance=1.0),
                              make_seeds(rng, 120, 12), 32, epoch=0))
    events.append(capped_event(rng, 12, 100))
    events.append(build_event(rng, 6, row_schedule(rng, 4, advance=1.0), make_seeds(rng, 6, 8),
                              16, epoch=1))
    for event in events:
        event.weights = [random_weight(rng) for _ in event.seeds]
    return events


def early_deadline_event(rng):
    """An event whose E comes before its words are releasable, so a discard finds none to release.

    No legal stream does this, because T_max + S <= E. Here clu reads P = 4 on the words of a
    packet of 9 x 6 words, which TM_PERIOD refuses, so E = 9 x 4 - 2 + S while T_max = 52. The
    rows advance one per word to row 34 and stay there. Only the words of row 34 have cells, and
    they wait for row 39 until T_max + S. The 128 seeds lie in rows 0 to 31, so their count is
    final early and B stays at 32 without a release, and the discard comes at E + 13, five cycles
    before T_max + S.
    """
    t_max = 9 * 6 - 2
    stall = 34
    seeds = [(row, 20 + 40 * i) for row in range(32) for i in range(4)]
    assert cap_seeds(seeds) == seeds
    schedule = [(min(k, stall), min(k + 1, stall), min(k, stall)) for k in range(t_max - 1)]
    schedule.append((stall, ROWS, stall))
    event = build_event(rng, 6, schedule, seeds, lambda k, pair: CELLS if pair >= stall else 0,
                        epoch=1)
    event.period = 4
    event.gap = 40
    event.weights = [random_weight(rng) for _ in event.seeds]
    return event


def check_early_deadline(events, event):
    """The early event is discarded whole before T_max + S, its hand-off still ending by E + K + 1."""
    words = [release(each.tc_cycles)[0] for each in events]
    releases = release_events([(each.start, each_words, each.seeds, each.t_max, each.period)
                               for each, each_words in zip(events, words)])
    released = releases[events.index(event)]
    ready = min(event.start + word.ready for word in words[events.index(event)] if word.stored)
    assert released.first is None and released.discard is not None
    assert released.deadline_start < released.discard < ready
    assert released.handoff <= released.deadline_start + DEADLINE + 1


def deadline_idle(event, words, released, previous_last):
    """Cycles from E on which a stored word of the event waits and none could be released.

    There are none for P of 6 or more, because every word is releasable by T_max + S and the
    previous event's release has ended by its own E + K + 1, both before E.
    """
    stored = [(word, at) for word, at in zip(words, released.cycles) if word.stored]
    end = released.discard if released.discard is not None else released.last
    idle = []
    for cycle in range(released.deadline_start, end + 1 if stored else 0):
        waiting = [(word, at) for word, at in stored if at is None or at >= cycle]
        if not waiting or waiting[0][1] == cycle:
            continue
        free = previous_last is None or previous_last < cycle
        if cycle == released.discard and free and event.start + waiting[0][0].ready <= cycle:
            continue
        idle.append(cycle)
    return idle


def check_deadline(segments, deadline):
    """The deadline events reach what they claim, according to the model, and no event of a
    segment that shares the FIFO leaves a word idle from E or hands off past E + K + 1."""
    by_event = {}
    for events in segments:
        words = [release(event.tc_cycles)[0] for event in events]
        releases = release_events([(event.start, event_words, event.seeds, event.t_max,
                                    event.period) for event, event_words in zip(events, words)])
        previous_last = None
        for event, event_words, released in zip(events, words, releases):
            if event.period == event.p:
                assert not deadline_idle(event, event_words, released, previous_last), event.seq
            previous_last = released.last
            if released.handoff is not None:
                assert released.handoff <= released.deadline_start + DEADLINE + 1, event.seq
        by_event.update(zip(map(id, events), releases))
    outcome = [by_event[id(event)] for event in deadline]
    assert all(outcome[i].discard is not None for i in (0, 2, 3, 5))
    assert all(outcome[i].discard is None for i in (1, 4, 6))
    assert outcome[1].first == outcome[0].discard + 1
    behind = deadline[3]
    own = min(behind.start + word.ready for word in release(behind.tc_cycles)[0] if word.stored)
    assert outcome[3].first == outcome[2].discard + 1 > own
    for index in (4, 6):
        short = deadline[index]
        assert outcome[index].first == outcome[index - 1].discard + 1
        assert short.start + short.t_max + S < outcome[index].first
        assert outcome[index].last < outcome[index].deadline_start


def check_directed(events, r2_banks):
    """The directed events test what they claim, according to the model."""
    def ids_of(event, row, phi):
        class Bank:
            r2 = r2_banks[event.epoch]
        words, _ = release(event.tc_cycles)
        found = []
        for word in words:
            if not word.stored:
                continue
            ids = assign(word.cells, word.pair, event.seeds, Bank)
            found += [i for cell, i in zip(word.cells, ids) if (cell.row, cell.phi) == (row, phi)]
        assert found, (row, phi)
        return found

    # Equidistant pairs go to the lower ID
    assert set(ids_of(events[0], 10, 52)) == {0}
    assert set(ids_of(events[0], 12, 81)) == {2}

    # Eleven seeds qualify and the nearest, with the highest IDs, wins
    event = events[1]
    qualifying = [i for i, (row, phi) in enumerate(event.seeds)
                  if (row - 20) ** 2 + (phi - 100) ** 2 <= 18 and abs(phi - 100) <= 3]
    assert len(qualifying) > 8
    assert set(ids_of(event, 20, 100)) == {event.seeds.index((21, 99))}

    # The only candidate three rows ahead is found at the latest seed time
    assert set(ids_of(events[2], 11, 60)) == {0}

    # The Q cap is reached, and the next events arrive while its residual waits
    words, q_cap = release(events[3].tc_cycles)
    assert q_cap and sum(1 for word in words if not word.stored) > 0
    last_ready = events[3].start + max(word.ready for word in words if word.stored)
    assert events[4].start < last_ready


def unp_cycles(event):
    lines = []
    by_word = {c.k: c for c in event.tc_cycles}
    open_row = 0
    for j in range(9 * event.p):
        values = {"valid": 1, "seq": event.seq, "epoch": event.epoch, "period": event.period,
                  "open_row": open_row, "open_next": open_row}
        if j in by_word:
            word = by_word[j]
            values.update({"tc": 1, "open_row": word.open_before,
                           "open_next": word.open_after, "pair": word.pair})
            mask = bits = 0
            for cell in word.cells:
                mask |= 1 << cell.slot
                bits |= cell_bits(cell) << (54 * cell.slot)
            values["cell_valid"] = mask
            values["cells"] = bits
            values["toa"] = toa_bits(word.cells)
            open_row = word.open_after
        if j == event.t_max:
            values["tc_end"] = 1
            values["open_next"] = ROWS
            open_row = ROWS
        lines.append(values)
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--events", type=int, default=150)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    # R2 from 0 to 18 over the layers in bank 0, random in bank 1
    r2_banks = [[layer % 19 for layer in range(LAYERS)],
                [rng.randrange(19) for _ in range(LAYERS)]]
    for layer in (18, 40, 5):
        r2_banks[1][layer] = 18

    # The main run, then a few events cut by a reset in mid-traffic, then events after the reset,
    # when both R2 banks are back at their reset value
    main_events = directed_events(rng) + random_events(rng, args.events)
    deadline = deadline_events(random.Random(args.seed * 8111 + 29))
    cut_events = random_events(rng, 4)
    after_events = random_events(rng, 4) + [stalled_event(rng)] + random_events(rng, 8)

    # Time mode after those, from a generator of its own so the events above stay as they were
    time_rng = random.Random(args.seed * 7919 + 17)
    time_events = time_phase_events(time_rng)
    commits, changes = commit_events(time_rng)
    commit_first = len(time_events)
    time_events += commits

    # Split mode between the main run and the reset, also from a generator of its own, with the
    # attenuation tables that were programmed. The other events get random weights.
    split_rng = random.Random(args.seed * 104729 + 3)
    atten_banks = [[min(255, 6 * d + split_rng.randrange(4)) for d in range(19)],
                   [min(255, 14 * d + 3) for d in range(19)]]
    groups = split_groups(split_rng, atten_banks)
    split_events = [event for group, _ in groups for event in group]
    weight_rng = random.Random(args.seed * 6151 + 11)
    for event in main_events + cut_events + after_events + time_events:
        event.weights = [random_weight(weight_rng) for _ in event.seeds]
    early = early_deadline_event(random.Random(args.seed * 5347 + 41))
    main_events += deadline + [early]
    events = main_events + split_events + cut_events + after_events + time_events

    placed_count = [0]

    def place(placed, cycle):
        for event in placed:
            cycle += event.gap
            placed_count[0] += 1
            event.seq = placed_count[0]
            event.start = cycle
            cycle += 9 * event.p
        return cycle

    # A bank change waits until every event before it has left clu
    def settled(placed):
        _, placed_ends = expect(placed, r2_banks, atten_banks)
        return placed_ends[-1]["cycle"] + 1

    cycle = place(main_events, 4)
    split_changes = []
    before = list(main_events)
    for group, modes in groups + [([], (0, 0))]:
        at = max(cycle, settled(before))
        split_changes += [(at, 0, modes[0]), (at, 1, modes[1])]
        cycle = place(group, at + SPLIT_GAP)
        before += group
    cycle = place(cut_events, cycle)
    reset_cycle = cut_events[2].start + 20
    cycle = reset_cycle + RESET_CYCLES + 3
    for seq, event in enumerate(after_events, start=AFTER_RESET_SEQ):
        cycle += event.gap
        event.seq = seq
        event.start = cycle
        cycle += 9 * event.p

    # Bank 1 enters time mode once the events before have left, then the time events follow
    before_words, before_ends = expect(after_events, [[R2_RESET] * LAYERS] * 2)
    cycle = max(cycle, before_ends[-1]["cycle"] + TIME_GAP)
    time_start = cycle - TIME_GAP // 2
    for seq, event in enumerate(time_events, start=after_events[-1].seq + 1):
        cycle += event.gap
        event.seq = seq
        event.start = cycle
        cycle += 9 * event.p
    total = cycle + DRAIN

    # Banks by cycle, checked against the epoch and mode of every event while it is in clu
    after_words, after_ends = expect(after_events + time_events, [[R2_RESET] * LAYERS] * 2)
    assert after_words[:len(before_words)] == before_words
    ends_by_seq = {end["seq"]: end["cycle"] for end in after_ends}
    bank_changes = [(time_start, 1, 1)]
    for when, index, bank, value in changes:
        event = time_events[commit_first + index]
        at = ends_by_seq[event.seq] + 1 if when == "after" else event.start - 1
        bank_changes.append((at, bank, value))
    time_mode = [[0, 0] for _ in range(total)]
    for at, bank, value in sorted(bank_changes):
        for c in range(at, total):
            time_mode[c][bank] = value
    for event in time_events:
        for c in range(event.start, ends_by_seq[event.seq] + 1):
            assert time_mode[c][event.epoch] == int(event.timed), \
                "bank %d changes while event %d is in clu" % (event.epoch, event.seq)

    unp = [{} for _ in range(total)]
    for event in events:
        for j, values in enumerate(unp_cycles(event)):
            if event.seq < AFTER_RESET_SEQ and event.start + j >= reset_cycle:
                break
            unp[event.start + j] = values
    for c in range(total):
        unp[c]["time_mode"] = time_mode[c][0] | (time_mode[c][1] << 1)

    # Split mode by cycle, checked against every event before the reset while it is in clu
    split_mode = [[0, 0] for _ in range(total)]
    for at, bank, value in sorted(split_changes):
        for c in range(at, total):
            split_mode[c][bank] = value
    _, split_ends = expect(main_events + split_events, r2_banks, atten_banks)
    for event, end in zip(main_events + split_events, split_ends):
        for c in range(event.start, end["cycle"] + 1):
            assert split_mode[c][event.epoch] == int(event.split), \
                "bank %d split mode changes while event %d is in clu" % (event.epoch, event.seq)
    assert split_changes[-1][0] < cut_events[0].start
    for c in range(total):
        unp[c]["split_mode"] = split_mode[c][0] | (split_mode[c][1] << 1)

    sed = [{} for _ in range(total)]
    for segment in (main_events + split_events + cut_events, after_events + time_events):
        not_before = 0
        for event in segment:
            source = (time_rng if event in time_events else
                      split_rng if event in split_events else rng)
            lines, last = sed_cycles(source, event, max(not_before, event.start + 1))
            for at, values in lines.items():
                if event.seq < AFTER_RESET_SEQ and at >= reset_cycle:
                    continue
                assert not sed[at], "sed streams overlap"
                sed[at] = values
            not_before = last + 1

    check_directed(events, r2_banks)
    check_deadline([main_events + split_events + cut_events, after_events + time_events], deadline)
    check_early_deadline(main_events, early)
    assert all(event.t_max <= 9 * event.p - 2 for event in events)
    check_split(split_events, atten_banks)
    words, ends = expect(main_events + split_events + cut_events, r2_banks, atten_banks)
    words = [word for word in words if word["cycle"] <= reset_cycle]
    ends = [end for end in ends if end["cycle"] <= reset_cycle]
    words += after_words
    ends += after_ends

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "unp.hex"), "w") as f:
        f.writelines(hex_line(UNP_FIELDS, v) + "\n" for v in unp)
    with open(os.path.join(args.out, "sed.hex"), "w") as f:
        f.writelines(hex_line(SED_FIELDS, v) + "\n" for v in sed)
    with open(os.path.join(args.out, "words.hex"), "w") as f:
        f.writelines(hex_line(WORD_FIELDS, v) + "\n" for v in words)
    with open(os.path.join(args.out, "ends.hex"), "w") as f:
        f.writelines(hex_line(END_FIELDS, v) + "\n" for v in ends)
    with open(os.path.join(args.out, "seeds.hex"), "w") as f:
        for event in events:
            for index, (row, phi) in enumerate(event.seeds):
                f.write(hex_line(SEED_FIELDS, {"seq": event.seq, "id": index,
                                               "pos": (row << 8) | phi}) + "\n")
    with open(os.path.join(args.out, "events.hex"), "w") as f:
        f.writelines(hex_line(EVENT_FIELDS, {"seq": event.seq, "epoch": event.epoch,
                                             "seed_count": len(event.seeds)}) + "\n"
                     for event in events)
    with open(os.path.join(args.out, "r2.hex"), "w") as f:
        f.writelines("%02x\n" % value for bank in r2_banks for value in bank)
    with open(os.path.join(args.out, "atten.hex"), "w") as f:
        f.writelines("%02x\n" % value for bank in atten_banks for value in bank)

    # The reset clears the statistic
    q_cap_events = sum(end["q_cap"] for end in after_ends)
    with open(os.path.join(args.out, "counts.txt"), "w") as f:
        f.write("%d %d %d %d %d %d\n" % (total, len(words), len(ends), q_cap_events, reset_cycle,
                                       RESET_CYCLES))
    timed_words = [word for word in words if word["toa"]]
    shared_cells = sum(bin(word["shared"]).count("1") for word in words)
    print("clu cases: %d events, %d cycles, %d words, %d Q cap events, %d words with ToA, "
          "%d shared cells" % (len(events), total, len(words), q_cap_events, len(timed_words),
                               shared_cells))


if __name__ == "__main__":
    main()
