"""Split-mode arithmetic of the specification (Seeds, Cluster assignment)."""

import math

ATTEN_ENTRIES = 19
ATTEN_MAX = 255
D_LIMIT = 128
F_ONE = 256
SHARED_MAX = 127


def _round(value):
    """round(x) = floor(x + 1/2) on an exact or very nearly exact value."""
    return math.floor(value + 0.5)


# LOG2_FRAC[m] = round(16 * log2(1 + m / 64)); no value lies within 0.001 of a half
LOG2_FRAC = [_round(16 * math.log2(1 + m / 64)) for m in range(64)]

# F[D] = round(256 / (1 + 2^(-D/16))) for D from 0 to 127; F[0] is exactly 128
F_TABLE = [_round(256 / (1 + 2 ** (-d / 16))) for d in range(D_LIMIT)]


def seed_weight(a):
    """G of a seed with smoothed value a: 16 * msb(a) + LOG2_FRAC[the six bits below it]."""
    if a <= 1:
        return 0
    n = a.bit_length() - 1
    m = ((a << 6) >> n) & 63
    return 16 * n + LOG2_FRAC[m]


def default_atten():
    return [8 * d for d in range(ATTEN_ENTRIES)]


def difference(g1, d1, g2, d2, atten):
    """D = (G(s1) - SPLIT_ATTEN[d1]) - (G(s2) - SPLIT_ATTEN[d2])."""
    return (g1 - atten[d1]) - (g2 - atten[d2])


def fraction(d):
    """f of s1 for a difference d, 0 to 256."""
    if d >= D_LIMIT:
        return F_ONE
    if d <= -D_LIMIT:
        return 0
    if d >= 0:
        return F_TABLE[d]
    return F_ONE - F_TABLE[-d]


def parts(e, f):
    """(E1, E2) of a cell of energy e with fraction f of s1."""
    e1 = (e * f + 128) >> 8
    return e1, e - e1


def exact_share(e, d):
    """E / (1 + 2^(-D/16)) in double precision, for the accuracy bound of a shared cell."""
    return e / (1 + 2.0 ** (-d / 16))

