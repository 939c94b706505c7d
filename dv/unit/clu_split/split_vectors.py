"""Cells for the split datapath of clu, with their parts and exact shares from the model."""

import argparse
import pathlib
import random
import struct

from abd_model import split

CELLS = 32
WEIGHT_MAX = 352                     # G of a seed with S2 of 2^22 - 1
ENERGY_MAX = 65535
D_RANGE = WEIGHT_MAX + split.ATTEN_MAX
RANDOM_SHARED = 22000


def decompose(rng, difference):
    """G1, A1, G2, A2 in their ranges with (G1 - A1) - (G2 - A2) = difference."""
    low = max(-split.ATTEN_MAX, difference - split.ATTEN_MAX)
    high = min(WEIGHT_MAX, difference + WEIGHT_MAX)
    term_first = rng.randint(low, high)
    term_second = term_first - difference
    terms = []
    for term in (term_first, term_second):
        weight = rng.randint(max(0, term), min(WEIGHT_MAX, term + split.ATTEN_MAX))
        terms.append((weight, weight - term))
    return terms[0][0], terms[0][1], terms[1][0], terms[1][1]


def spread_energy(rng):
    """Energies spread over 1 to 65535, half uniform and half uniform in log2."""
    if rng.random() < 0.5:
        return rng.randint(1, ENERGY_MAX)
    return min(ENERGY_MAX, max(1, int(2 ** rng.uniform(0, 16))))


def cell(weight_first, atten_first, weight_second, atten_second, energy, share):
    difference = split.difference(weight_first, 0, weight_second, 1, [atten_first, atten_second])
    fraction = split.fraction(difference) if share else split.F_ONE
    first, second = split.parts(energy, fraction)
    exact = split.exact_share(energy, difference)
    return (weight_first, weight_second, atten_first, atten_second, energy, share, first, second,
            difference, struct.unpack("<Q", struct.pack("<d", exact))[0])


def build(rng):
    cells = []
    edges = (-128, -127, -1, 0, 1, 127, 128)

    # EVERY DIFFERENCE
    for difference in range(-D_RANGE, D_RANGE + 1):
        for energy in (spread_energy(rng), spread_energy(rng)):
            cells.append(cell(*decompose(rng, difference), energy, 1))

    # ENERGY EDGES
    for difference in range(-140, 141):
        for energy in (0, 1, ENERGY_MAX):
            cells.append(cell(*decompose(rng, difference), energy, 1))
    for difference in edges:
        for energy in (0, 1, 2, 255, 256, 511, ENERGY_MAX - 1, ENERGY_MAX):
            cells.append(cell(*decompose(rng, difference), energy, 1))

    # WEIGHT AND ATTENUATION EDGES
    for weight_first in (0, WEIGHT_MAX):
        for atten_first in (0, split.ATTEN_MAX):
            for weight_second in (0, WEIGHT_MAX):
                for atten_second in (0, split.ATTEN_MAX):
                    for energy in (0, 1, ENERGY_MAX, spread_energy(rng)):
                        for share in (0, 1):
                            cells.append(cell(weight_first, atten_first, weight_second,
                                              atten_second, energy, share))
    for _ in range(400):
        weights = [rng.choice((0, WEIGHT_MAX, rng.randint(0, WEIGHT_MAX))) for _ in range(2)]
        attens = [rng.choice((0, split.ATTEN_MAX, rng.randint(0, split.ATTEN_MAX))) for _ in range(2)]
        cells.append(cell(weights[0], attens[0], weights[1], attens[1], spread_energy(rng), 1))

    # SHARE CLEAR
    for _ in range(1000):
        difference = rng.randint(-D_RANGE, D_RANGE)
        energy = rng.choice((0, 1, ENERGY_MAX, spread_energy(rng)))
        cells.append(cell(*decompose(rng, difference), energy, 0))

    # RANDOM SHARED CELLS
    shared = 0
    while shared < RANDOM_SHARED:
        difference = rng.randint(-split.D_LIMIT + 1, split.D_LIMIT - 1)
        entry = cell(*decompose(rng, difference), spread_energy(rng), 1)
        if entry[6] and entry[7]:
            cells.append(entry)
            shared += 1

    rng.shuffle(cells)
    while len(cells) % CELLS:
        cells.append(cell(0, 0, 0, 0, 0, 0))
    return cells


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()
    folder = pathlib.Path(arguments.out)
    folder.mkdir(parents=True, exist_ok=True)
    cells = build(random.Random(arguments.seed))
    lines = ["%d %d %d %d %d %d %d %d %d %016x" % entry for entry in cells]
    (folder / "cells.txt").write_text("\n".join(lines) + "\n")
    shared = sum(1 for entry in cells if entry[5] and entry[6] and entry[7])
    print("%d cells, %d shared, %d cycles" % (len(cells), shared, len(cells) // CELLS))


if __name__ == "__main__":
    main()
