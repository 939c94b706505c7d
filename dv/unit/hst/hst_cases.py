#!/usr/bin/env python3
"""Stimulus at the unpacker bus and expected seeds of the hst and sed unit test."""

import argparse
import os
import random

from abd_model.cluster import Cell, histogram, smooth, find_seeds
from abd_model.config import Config, ROWS, PHI_BINS

CELLS = 32
H_MAX = (1 << 16) - 1
ROW_CLOSED = 64

# Packed unpacker bus, most significant field first
UNP_FIELDS = [("reset", 1), ("valid", 1), ("first", 1), ("seq", 16), ("epoch", 1), ("tc", 1), ("tc_end", 1),
              ("open_row", 7), ("open_next", 7), ("pair", 6), ("cell_valid", 32),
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
    return events


# STREAM AND EXPECTED SEEDS
def build(rng, out):
    banks = make_banks()
    lines = []
    expected = []
    seq = rng.randrange(1 << 16)
    for name, epoch, p, cells, mode in make_events(rng):
        cfg = banks[epoch]
        if mode in ("three_open_at_end", "full_packet"):
            cycles = three_open_tail(schedule([c for c in cells if c[0] < 30], rng, "eager", 30),
                                     cells, rng, 30)
            if mode == "full_packet":
                # Idle TC words keep row 30 open until the TC section fills the packet
                while len(cycles) < 9 * p - 2:
                    cycles.insert(len(cycles) - 2, (30, 30, 30, []))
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
        seeds, seed_cap, window_cap = find_seeds(smooth(histogram(model_cells, cfg), cfg), cfg)
        expected.append((name, seq, seeds, seed_cap, window_cap))

    for _ in range(40):
        lines.append(0)

    with open(os.path.join(out, "stimulus.hex"), "w") as handle:
        for line in lines:
            handle.write("%x\n" % line)
    with open(os.path.join(out, "expected.hex"), "w") as handle:
        for name, seq, seeds, seed_cap, window_cap in expected:
            handle.write("%x %x %x %x\n" % (seq, len(seeds), int(seed_cap), int(window_cap)))
            for row, phi in seeds:
                handle.write("%x %x\n" % (row, phi))
    with open(os.path.join(out, "events.txt"), "w") as handle:
        for name, seq, seeds, seed_cap, window_cap in expected:
            handle.write("%04x %-24s seeds %3d seed_cap %d window_cap %d\n" %
                         (seq, name, len(seeds), seed_cap, window_cap))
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
