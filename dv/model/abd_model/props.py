import math

import numpy as np

PROP_MAX = (1 << 16) - 1
MEAN_SCALE = 1 << 8         # u8.8
FRACTION_SCALE = 1 << 15    # u1.15
WIDTH_SCALE = 1 << 8        # u8.8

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


def properties(sums):
    """The bit-exact property algorithm of the chip."""
    # The integer algorithm is not specified yet; the rounded exact values stand in for it
    return exact(sums)
