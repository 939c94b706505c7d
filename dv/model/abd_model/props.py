import math

import numpy as np

PROP_MAX = (1 << 16) - 1
MEAN_SCALE = 1 << 8         # u8.8
FRACTION_SCALE = 1 << 15    # u1.15
WIDTH_SCALE = 1 << 8        # u8.8
TIME_SCALE = 1 << 6         # u10.6
TIME_K = 14

FIELDS = ("mean_row", "mean_phi", "mean_layer", "frac0", "frac1", "frac2",
          "width_row", "width_phi", "width_layer")


def _round(value):
    return min(PROP_MAX, max(0, int(math.floor(value + 0.5))))


def reference(sums):
    """Double-precision properties rounded to the output format."""
    if sums.E == 0:
        return dict.fromkeys(FIELDS, 0)
    energy = np.float64(sums.E)
    result = {}
    for name, first, second in (("row", sums.Ex, sums.Ex2), ("phi", sums.Ey, sums.Ey2),
                                ("layer", sums.El, sums.El2)):
        mean = np.float64(first) / energy
        variance = max(np.float64(second) / energy - mean * mean, 0.0)
        result["mean_" + name] = _round(mean * MEAN_SCALE)
        result["width_" + name] = _round(np.sqrt(variance) * WIDTH_SCALE)
    for region in range(3):
        result["frac%d" % region] = _round(np.float64(sums.Er[region]) / energy * FRACTION_SCALE)
    return result


def exact(sums):
    """Exact rational properties rounded to the output format, for the tolerance checks."""
    if sums.E == 0:
        return dict.fromkeys(FIELDS, 0)
    result = {}
    for name, first, second in (("row", sums.Ex, sums.Ex2), ("phi", sums.Ey, sums.Ey2),
                                ("layer", sums.El, sums.El2)):
        # floor(first * 256 / E + 1/2) in integers
        result["mean_" + name] = min(PROP_MAX, (2 * first * MEAN_SCALE + sums.E) // (2 * sums.E))
        numerator = second * sums.E - first * first
        scaled = numerator * WIDTH_SCALE * WIDTH_SCALE
        denominator = sums.E * sums.E
        # round(sqrt(scaled / denominator)) = floor(sqrt(scaled / denominator) + 1/2)
        root = math.isqrt(4 * scaled // denominator)
        result["width_" + name] = min(PROP_MAX, (root + 1) // 2)
    for region in range(3):
        result["frac%d" % region] = (2 * sums.Er[region] * FRACTION_SCALE + sums.E) // (2 * sums.E)
    return result


# BIT-EXACT ALGORITHM
def _table_entry(index):
    divisor = (1 << 15) + 128 * index + 64
    return ((1 << 32) + divisor) // (2 * divisor)


RECIPROCAL_TABLE = [_table_entry(index) for index in range(256)]


def reciprocal(energy):
    """Leading-one position n of E and R1, about 2^43 / M with M = E normalized to 24 bits."""
    n = energy.bit_length() - 1
    normalized = energy << (23 - n) if n <= 23 else energy >> (n - 23)
    entry = RECIPROCAL_TABLE[(normalized >> 15) & 0xFF]
    error = (1 << 39) - normalized * entry
    return n, 16 * entry + ((entry * (error >> 16)) >> 19)


def _scaled(value, shift):
    return value << shift if shift >= 0 else value >> -shift


def properties(sums):
    """The bit-exact property algorithm of the chip."""
    if sums.E == 0:
        return dict.fromkeys(FIELDS, 0)
    n, r1 = reciprocal(sums.E)
    result = {}
    for name, first, second in (("row", sums.Ex, sums.Ex2), ("phi", sums.Ey, sums.Ey2),
                                ("layer", sums.El, sums.El2)):
        scaled = _scaled(first, 16 - n)
        result["mean_" + name] = min(PROP_MAX, (scaled * r1 + (1 << 27)) >> 28)

        numerator = sums.E * second - first * first
        radicand = _scaled(numerator, 2 * (8 - n))
        root = math.isqrt(radicand)
        if radicand - root * root > root:
            root += 1
        result["width_" + name] = min(PROP_MAX, (root * r1 + (1 << 19)) >> 20)
    for region in range(3):
        scaled = _scaled(sums.Er[region], 23 - n)
        result["frac%d" % region] = min(PROP_MAX, (scaled * r1 + (1 << 27)) >> 28)
    return result


# CLUSTER TIME
def cluster_time(et, ett):
    """T = E*t / Et in u10.6 by the reciprocal of Et; Et = 0 gives 0."""
    if et == 0:
        return 0
    n, r1 = reciprocal(et)
    scaled = _scaled(ett, TIME_K - n)
    return min(PROP_MAX, (scaled * r1 + (1 << 27)) >> 28)


def time_reference(et, ett):
    """Double-precision E*t / Et rounded half up to u10.6."""
    if et == 0:
        return 0
    return _round(np.float64(ett) / np.float64(et) * TIME_SCALE)


def time_exact(et, ett):
    if et == 0:
        return 0
    return min(PROP_MAX, (2 * ett * TIME_SCALE + et) // (2 * et))
