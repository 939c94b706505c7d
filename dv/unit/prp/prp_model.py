"""Cluster property arithmetic, written from the property algorithm of the interface specification."""

import math

PROP_MAX = 0xFFFF
TABLE_BITS = 8
MEAN_SHIFT = 16
FRACTION_SHIFT = 23
ROOT_SCALE = 8


def reciprocal_table():
    table = []
    for index in range(1 << TABLE_BITS):
        middle = (1 << 15) + (index << 7) + (1 << 6)
        table.append(((1 << 32) + middle) // (2 * middle))
    return table


TABLE = reciprocal_table()


def reciprocal(energy):
    """Return (n, R1) with R1 close to 2**43 / M and M = energy normalized to 24 bits."""
    n = energy.bit_length() - 1
    m = (energy << 23) >> n
    r0 = TABLE[(m >> 15) & 0xFF]
    d = (1 << 39) - m * r0
    assert -(1 << 31) <= d < (1 << 31)
    r1 = 16 * r0 + ((r0 * (d >> 16)) >> 19)
    assert r1 < (1 << 20)
    return n, r1


def ratio(total, n, r1, shift):
    scaled = (total << shift) >> n
    return min((scaled * r1 + (1 << 27)) >> 28, PROP_MAX)


def width(energy, first, second, n, r1):
    numerator = energy * second - first * first
    assert numerator >= 0
    shift = 2 * (n - ROOT_SCALE)
    radicand = numerator >> shift if shift >= 0 else numerator << -shift
    root = math.isqrt(radicand)
    if radicand - root * root > root:
        root += 1
    return min((root * r1 + (1 << 19)) >> 20, PROP_MAX)


def properties(sums):
    """sums: dict with e, ex, ex2, ey, ey2, el, el2, er (list of 3). Returns the nine 16-bit fields."""
    energy = sums["e"]
    if energy == 0:
        return dict(mean_row=0, mean_phi=0, mean_layer=0, frac=[0, 0, 0],
                    width_row=0, width_phi=0, width_layer=0)
    n, r1 = reciprocal(energy)
    return dict(
        mean_row=ratio(sums["ex"], n, r1, MEAN_SHIFT),
        mean_phi=ratio(sums["ey"], n, r1, MEAN_SHIFT),
        mean_layer=ratio(sums["el"], n, r1, MEAN_SHIFT),
        frac=[ratio(region, n, r1, FRACTION_SHIFT) for region in sums["er"]],
        width_row=width(energy, sums["ex"], sums["ex2"], n, r1),
        width_phi=width(energy, sums["ey"], sums["ey2"], n, r1),
        width_layer=width(energy, sums["el"], sums["el2"], n, r1),
    )
