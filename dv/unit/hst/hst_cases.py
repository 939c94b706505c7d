#!/usr/bin/env python3
"""Stimulus at the unpacker bus and expected seeds of the hst and sed unit test."""

import argparse
import copy
import os
import random

from abd_model.cluster import Cell, HIST_MAX, histogram, smooth, find_seeds
from abd_model.config import Config, ROWS, PHI_BINS
from abd_model.split import seed_weight

CELLS = 32
H_MAX = (1 << 16) - 1
ROW_CLOSED = 64
HALF_WIDTH_MAX = 6
# Largest smoothed value: three rows of saturated bins under the widest phi smoothing
S2_MAX = sum(HIST_MAX >> abs(offset) for offset in range(-HALF_WIDTH_MAX, HALF_WIDTH_MAX + 1))

# Packed unpacker bus, most significant field first. A threshold line carries no bus word: its
# cell field holds a new seed threshold in bits 21:0 and the bank in bit 22.
UNP_FIELDS = [("reset", 1), ("threshold", 1), ("valid", 1), ("first", 1), ("seq", 16), ("epoch", 1),
              ("tc", 1), ("tc_end", 1), ("open_row", 7), ("open_next", 7), ("pair", 6), ("cell_valid", 32),
              ("cells", 32 * 54)]


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), (name, value)
        word = (word << width) | value
    return word


def cell_word(row, phi, h):
    return row | (phi << 6) | (h << 36)


# CONFIGURATION BANKS
def make_banks():
    bank0 = Config()
    bank0.half_width = [row % 7 for row in range(ROWS)]
    # Rows 40 to 42 all take the widest smoothing, so a seed can reach S2_MAX
    bank0.half_width[40] = bank0.half_width[42] = HALF_WIDTH_MAX
    bank1 = Config()
    bank1.rows = 48
    bank1.phi_bins = 160
    bank1.seed_threshold = 200
    bank1.half_width = [0] * ROWS
    return [bank0, bank1]


# ROW SCHEDULES
def schedule(cells, rng, mode, rows):
    """TC cycles (open_row, open_next, pair, cells) that deliver every cell in row order."""
    pending = {}
    for cell in cells:
        pending.setdefault(cell[0], []).append(cell)
    for row in pending:
        rng.shuffle(pending[row])
    cycles = []
    open_row = 0
    last = max(pending) if pending else -1

    def remaining(row):
        return len(pending.get(row, []))

    while open_row <= last:
        if mode == "two_per_cycle":
            pair = open_row
        elif mode == "wide" and open_row + 2 < ROWS and remaining(open_row + 2) and rng.random() < 0.3:
            pair = open_row + 1     # row o stays open while o+2 takes cells
        elif remaining(open_row) == 0 and open_row + 1 < ROWS and rng.random() < 0.5:
            pair = open_row + 1
        else:
            pair = open_row
        taken = []
        for row in (pair, pair + 1):
            while pending.get(row) and len(taken) < CELLS:
                taken.append(pending[row].pop())
        if mode == "two_per_cycle":
            # Enough slots are given to each row so that two rows close every cycle
            assert remaining(pair) == 0 and remaining(pair + 1) == 0, "row too dense for the mode"
        closable = 0
        for row in (open_row, open_row + 1):
            if row < ROWS and remaining(row) == 0 and closable == row - open_row:
                closable += 1
        if mode in ("lazy", "wide") and closable and rng.random() < 0.3 and taken:
            closable = rng.randrange(closable + 1)
        if closable == 0 and not taken:
            closable = 1 if remaining(open_row) == 0 else 0
        open_next = min(open_row + closable, ROW_CLOSED)
        cycles.append((open_row, open_next, pair, taken))
        open_row = open_next
    if mode == "two_per_cycle":
        while open_row < rows:
            pair = min(open_row, ROWS - 1)
            cycles.append((open_row, min(open_row + 2, ROW_CLOSED), pair, []))
            open_row = min(open_row + 2, ROW_CLOSED)
    return cycles


def three_open_tail(cycles, cells, rng, row):
    """Ends the TC section with rows row, row+1 and row+2 all open and holding cells."""
    open_row = cycles[-1][1] if cycles else 0
    while open_row < row:
        step = min(2, row - open_row)
        cycles.append((open_row, open_row + step, open_row, []))
        open_row += step
    low = [cell for cell in cells if cell[0] in (row, row + 1)]
    high = [cell for cell in cells if cell[0] == row + 2]
    rng.shuffle(low)
    cycles.append((row, row, row, low[:CELLS]))
    cycles.append((row, row, row + 1, [cell for cell in low[CELLS:] if cell[0] == row + 1] + high))
    return cycles


def lagging_tail(cycles, cells, row):
    """Closes two rows on each of the two cycles before the TC end, which leaves rows row, row+1
    and row+2 open and holding cells, with the row engine two rows behind."""
    open_row = cycles[-1][1] if cycles else 0
    while open_row < row - 4:
        step = min(2, row - 4 - open_row)
        cycles.append((open_row, open_row + step, open_row, []))
        open_row += step

    def in_rows(*rows):
        return [cell for cell in cells if cell[0] in rows]

    cycles.append((row - 4, row - 2, row - 4, in_rows(row - 4, row - 3)))
    cycles.append((row - 2, row, row - 1, in_rows(row - 1, row)))
    cycles.append((row, row, row + 1, in_rows(row + 1, row + 2)))
    return cycles


# EVENT SHAPES
def random_cells(rng, count, rows, phi_bins, h_max=4000, row_range=None, phi_range=None):
    low_row, high_row = row_range or (0, rows - 1)
    low_phi, high_phi = phi_range or (0, phi_bins - 1)
    return [(rng.randint(low_row, min(high_row, rows - 1)),
             rng.randint(low_phi, min(high_phi, phi_bins - 1)),
             rng.randint(1, h_max)) for _ in range(count)]


def isolated(rows_list, per_row, spacing, h, phi_start=1):
    return [(row, phi_start + spacing * index, h) for row in rows_list for index in range(per_row)]


def make_events(rng):
    events = []     # (name, epoch, p, cells, mode)

    def add(name, epoch, cells, mode="eager", p=6):
        events.append((name, epoch, p, cells, mode))

    add("two_per_cycle_sparse", 0, [(row, rng.randrange(192), rng.randint(50, 3000))
                                    for row in range(64) for _ in range(rng.randint(0, 3))],
        "two_per_cycle")
    # Sixteen cells in each row of every pair, so both store banks are written and read on every
    # one of the 32 cycles
    add("two_per_cycle_full", 0, [(row, rng.randrange(192), rng.randint(50, 6000))
                                  for row in range(64) for _ in range(16)], "two_per_cycle")
    add("dense_rows", 0, random_cells(rng, 600, 64, 192, row_range=(5, 30)), "eager", 12)
    add("shower_columns", 0, random_cells(rng, 400, 64, 192, 60000, (20, 31), (90, 93)), "eager", 12)
    add("full_occupancy", 0, random_cells(rng, 32 * 100, 64, 192, H_MAX), "eager", 12)
    # Saturated bins next to bins just below the limit, so a wrapped sum moves the seed
    near_limit = [(row, phi + 1, H_MAX) for row, phi in ((7, 100), (30, 10))] * 15
    near_limit += [(7, 101, 56975), (30, 11, 56975)]
    add("saturation", 0, [(7, 100, H_MAX)] * 16 + [(7, 100, 1016)] + [(30, 10, H_MAX)] * 96 +
        near_limit, "eager")
    plateau = [(row, phi, 500) for row in range(10, 21) for phi in range(50, 71)]
    add("plateau", 1, plateau, "eager", 12)
    add("seed_cap", 0, isolated(range(0, 64, 3), 12, 4, 900), "eager", 12)
    add("window_cap", 0, isolated([8, 10, 12, 14], 10, 4, 900), "eager")
    add("seeds_every_eight_rows", 0, isolated([4, 12, 20, 28], 32, 5, 900), "eager")
    add("both_caps", 0, isolated(range(0, 64, 2), 20, 4, 900), "eager", 12)
    add("empty", 0, [], "eager")
    add("empty_after_empty", 1, [], "eager")
    add("small_geometry", 1, random_cells(rng, 300, 48, 160), "lazy", 6)
    add("wide_open_rows", 0, random_cells(rng, 400, 64, 192, 5000), "wide", 12)
    add("last_rows_open", 0, random_cells(rng, 90, 64, 192, 3000, (61, 63)), "eager")
    add("single_cell", 0, [(0, 0, 300)], "eager")
    add("three_open_at_end", 0, random_cells(rng, 60, 64, 192, 4000, (20, 29)) +
        isolated([30, 32], 8, 9, 2000) + isolated([31], 8, 9, 2000, 5), "three_open_at_end")
    add("full_packet", 0, random_cells(rng, 60, 64, 192, 4000, (20, 29)) +
        isolated([30, 32], 8, 9, 2000) + isolated([31], 8, 9, 2000, 5), "full_packet")
    add("right_after_full_packet", 1, random_cells(rng, 64, 48, 160, 4000, (0, 1)), "eager")
    add("before_reset", 0, [], "eager")
    add("cut_by_reset", 0, random_cells(rng, 300, 64, 192), "reset")
    add("after_reset", 1, random_cells(rng, 100, 48, 160, 4000), "eager")
    add("corner_cell", 1, [(47, 159, 3000)], "eager")
    # Seed weights at the thresholds (64 in bank 0, where row 7 has no phi smoothing, and 200 in
    # bank 1) with a cell one unit below each, and at the largest smoothed value
    add("weight_at_threshold", 0, [(7, 30, 128), (7, 60, 127), (21, 90, 129)], "eager")
    add("weight_at_threshold_bank1", 1, [(5, 20, 400), (5, 40, 399), (5, 60, 401), (9, 80, 1)],
        "eager")
    add("weight_largest", 0, [(row, phi, H_MAX) for row in range(40, 43) for phi in range(94, 107)
                              for _ in range(17)], "eager", 12)
    for index in range(24):
        epoch = rng.randrange(2)
        rows = 64 if epoch == 0 else 48
        phi_bins = 192 if epoch == 0 else 160
        count = rng.choice([0, 5, 40, 200, 500])
        low = rng.randrange(rows)
        cells = random_cells(rng, count, rows, phi_bins, rng.choice([300, 4000, H_MAX]),
                             (low, min(rows - 1, low + rng.randint(0, 40))))
        add("random_%d" % index, epoch, cells, rng.choice(["eager", "lazy", "wide"]),
            rng.choice([6, 12, 24]))
    # A threshold of 0 lets seeds of S2 = 1 (G = 0) through. S2 = 0 is never a seed, because a seed
    # is strictly above its earlier neighbours. Bank 1 keeps this threshold to the end of the run.
    add("threshold_zero", 1, 0, "retune")
    add("weight_unit_seeds", 1, [(3, 10, 2), (3, 20, 3), (3, 30, 4), (3, 40, 1), (10, 50, 5),
                                 (20, 70, 7)] + random_cells(rng, 40, 48, 160, 6), "eager")
    # A full packet whose TC end leaves three rows open behind a lagging row engine, followed by
    # an event with T_max = 0 (its TC end two cycles later, at word 0) and by one with T_max = 1.
    # Their cells come from a copy of the generator, so the stimulus of the events above is
    # unchanged.
    rng = copy.deepcopy(rng)
    for p, row in ((6, 49), (24, 61)):
        for follower, follower_cells, mode in (
                ("empty", [], "eager"),
                ("one_word", random_cells(rng, 24, 48, 160, 4000, (0, 1)), "one_word")):
            tail = [(tail_row, 3 + 11 * index + 5 * (tail_row % 2), 1500 + 100 * index)
                    for tail_row in (row - 4, row - 3, row - 1, row, row + 1, row + 2)
                    for index in range(5)]
            add("lagging_tail_p%d" % p, 0, random_cells(rng, 150, 64, 192, 4000, (10, row - 9)) + tail,
                "lagging_tail", p)
            add("%s_after_lagging_tail_p%d" % (follower, p), 1, follower_cells, mode, p)
    return events


# STREAM AND EXPECTED SEEDS
def build(rng, out):
    banks = make_banks()
    active = [copy.deepcopy(bank) for bank in banks]
    lines = []
    expected = []
    seq = rng.randrange(1 << 16)
    for name, epoch, p, cells, mode in make_events(rng):
        if mode == "retune":
            # Idle words first, so no event of the bank is still in the seed finder
            lines.extend(pack(UNP_FIELDS, {}) for _ in range(64))
            lines.append(pack(UNP_FIELDS, {"threshold": 1, "cells": cells | (epoch << 22)}))
            active[epoch].seed_threshold = cells
            continue
        cfg = active[epoch]
        if mode in ("three_open_at_end", "full_packet"):
            cycles = three_open_tail(schedule([c for c in cells if c[0] < 30], rng, "eager", 30),
                                     cells, rng, 30)
            if mode == "full_packet":
                # Idle TC words keep row 30 open until the TC section fills the packet
                while len(cycles) < 9 * p - 2:
                    cycles.insert(len(cycles) - 2, (30, 30, 30, []))
        elif mode == "lagging_tail":
            row = max(cell[0] for cell in cells) - 2
            cycles = lagging_tail(schedule([c for c in cells if c[0] < row - 4], rng, "eager", row - 4),
                                  cells, row)
            while len(cycles) < 9 * p - 2:
                cycles.insert(len(cycles) - 3, (row - 4, row - 4, row - 4, []))
        elif mode == "one_word":
            assert len(cells) <= CELLS and all(cell[0] < 2 for cell in cells)
            cycles = [(0, 0, 0, list(cells))]
        else:
            cycles = schedule(cells, rng, "eager" if mode == "reset" else mode, cfg.rows)
        words = 9 * p
        while len(cycles) > words - 2:
            p += 6
            words = 9 * p
        seq = (seq + 1) & 0xFFFF
        base = {"valid": 1, "seq": seq, "epoch": epoch}
        lines.append(pack(UNP_FIELDS, dict(base, first=1, tc_end=int(not cycles),
                                           open_next=ROW_CLOSED if not cycles else 0)))
        if mode == "reset":
            # The core is reset on the sixth TC word and the rest of the packet never arrives
            cycles = cycles[:5]
        for index, (open_row, open_next, pair, taken) in enumerate(cycles):
            last = index == len(cycles) - 1 and mode != "reset"
            slots = rng.sample(range(CELLS), len(taken))
            cell_valid = 0
            cell_bus = 0
            for slot, (row, phi, h) in zip(slots, taken):
                cell_valid |= 1 << slot
                cell_bus |= cell_word(row, phi, h) << (54 * slot)
            lines.append(pack(UNP_FIELDS, dict(base, tc=1, tc_end=int(last), open_row=open_row,
                                               open_next=ROW_CLOSED if last else open_next,
                                               pair=pair, cell_valid=cell_valid,
                                               cells=cell_bus)))
        if mode == "reset":
            lines.append(pack(UNP_FIELDS, {"reset": 1}))
            continue
        for _ in range(words - 1 - len(cycles)):
            lines.append(pack(UNP_FIELDS, base))

        model_cells = [Cell(slot=0, row=row, phi=phi, layer=0, type=0, e=1, H=h)
                       for row, phi, h in cells]
        smoothed = smooth(histogram(model_cells, cfg), cfg)
        seeds, seed_cap, window_cap = find_seeds(smoothed, cfg)
        values = [int(smoothed[row, phi]) for row, phi in seeds]
        expected.append((name, seq, seeds, values, seed_cap, window_cap, cfg.seed_threshold))

    for _ in range(40):
        lines.append(0)

    with open(os.path.join(out, "stimulus.hex"), "w") as handle:
        for line in lines:
            handle.write("%x\n" % line)
    with open(os.path.join(out, "expected.hex"), "w") as handle:
        for name, seq, seeds, values, seed_cap, window_cap, threshold in expected:
            handle.write("%x %x %x %x\n" % (seq, len(seeds), int(seed_cap), int(window_cap)))
            for (row, phi), value in zip(seeds, values):
                handle.write("%x %x %x\n" % (row, phi, seed_weight(value)))
    with open(os.path.join(out, "events.txt"), "w") as handle:
        for name, seq, seeds, values, seed_cap, window_cap, threshold in expected:
            handle.write("%04x %-26s seeds %3d seed_cap %d window_cap %d S2 %s\n" %
                         (seq, name, len(seeds), seed_cap, window_cap,
                          "%d to %d" % (min(values), max(values)) if values else "none"))

    # The weight cases must reach the values they are there for
    at_threshold = sum(value == threshold for _, _, _, values, _, _, threshold in expected
                       for value in values)
    unit_seeds = sum(value == 1 for item in expected for value in item[3])
    largest = max(value for item in expected for value in item[3])
    assert at_threshold >= 4 and unit_seeds >= 2 and largest == S2_MAX, \
        (at_threshold, unit_seeds, largest)
    print("hst cases: %d seeds at their threshold, %d of S2 = 1, largest S2 %d" %
          (at_threshold, unit_seeds, largest))
    with open(os.path.join(out, "config.hex"), "w") as handle:
        for cfg in banks:
            handle.write("%x %x %x\n" % (cfg.rows, cfg.phi_bins, cfg.seed_threshold))
            for row in range(ROWS):
                handle.write("%x\n" % cfg.half_width[row])
    return len(lines), len(expected)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    cycles, events = build(rng, args.out)
    print("hst cases: %d cycles, %d events" % (cycles, events))


if __name__ == "__main__":
    main()
