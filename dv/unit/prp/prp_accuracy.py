"""Accuracy of the property algorithm against double precision on random and edge clusters."""

import sys

import types

import numpy as np
from abd_model import props

ROWS, PHIS, LAYERS = 64, 192, 47
CELL_E_MAX = (1 << 16) - 1
CELLS_MAX = (1 << 13) - 1


def sums_of(cells):
    x, y, l, e = (cells[:, k].astype(object) for k in range(4))
    region = cells[:, 4]
    return dict(
        e=int(e.sum()), ex=int((e * x).sum()), ex2=int((e * x * x).sum()),
        ey=int((e * y).sum()), ey2=int((e * y * y).sum()),
        el=int((e * l).sum()), el2=int((e * l * l).sum()),
        er=[int(e[region == k].sum()) for k in range(3)],
    )


def time_sums(cells, toa):
    """Et and E*t of a cluster whose cells have the ToA given (0 for an untimed cell)."""
    e = cells[:, 3].astype(object)
    t = np.asarray(toa).astype(object)
    return dict(et=int(e[t > 0].sum()), ett=int((e * t).sum()))


def properties(sums):
    """The bit-exact algorithm of the reference model, with the region fractions as a list.

    Sums that carry et and ett also give the cluster time and its valid bit.
    """
    result = props.properties(types.SimpleNamespace(
        E=sums["e"], Ex=sums["ex"], Ex2=sums["ex2"], Ey=sums["ey"], Ey2=sums["ey2"],
        El=sums["el"], El2=sums["el2"], Er=sums["er"]))
    result["frac"] = [result["frac%d" % region] for region in range(3)]
    if "et" in sums:
        result["time_valid"] = int(sums["et"] > 0)
        result["time"] = props.cluster_time(sums["et"], sums["ett"])
    return result


def time_reference(cells, toa):
    e = cells[:, 3].astype(np.float64)
    t = np.asarray(toa, dtype=np.float64)
    timed = t > 0
    if not timed.any():
        return 0
    return np.floor(64.0 * (e[timed] * t[timed]).sum() / e[timed].sum() + 0.5)


def reference(cells):
    e = cells[:, 3].astype(np.float64)
    total = e.sum()
    result = {}
    for name, column in (("row", 0), ("phi", 1), ("layer", 2)):
        value = cells[:, column].astype(np.float64)
        mean = (e * value).sum() / total
        variance = (e * (value - mean) ** 2).sum() / total
        result["mean_" + name] = np.floor(256.0 * mean + 0.5)
        result["width_" + name] = np.floor(256.0 * np.sqrt(variance) + 0.5)
    result["frac"] = [np.floor(32768.0 * e[cells[:, 4] == k].sum() / total + 0.5) for k in range(3)]
    return result


def cluster(rng, count, energy, spread):
    cells = np.zeros((count, 5), dtype=np.int64)
    if spread == "window":
        row = rng.integers(0, ROWS)
        phi = rng.integers(0, PHIS)
        cells[:, 0] = np.clip(row + rng.integers(-3, 4, count), 0, ROWS - 1)
        cells[:, 1] = np.clip(phi + rng.integers(-3, 4, count), 0, PHIS - 1)
    elif spread == "corners":
        cells[:, 0] = rng.choice([0, ROWS - 1], count)
        cells[:, 1] = rng.choice([0, PHIS - 1], count)
    elif spread == "high":
        cells[:, 0] = ROWS - 1 - rng.integers(0, 2, count)
        cells[:, 1] = PHIS - 1 - rng.integers(0, 2, count)
    else:
        cells[:, 0] = rng.integers(0, ROWS, count)
        cells[:, 1] = rng.integers(0, PHIS, count)
    cells[:, 2] = rng.integers(0, LAYERS, count) if rng.random() < 0.7 else rng.choice([0, LAYERS - 1], count)
    if energy == "equal":
        cells[:, 3] = rng.integers(1, CELL_E_MAX + 1)
    elif energy == "max":
        cells[:, 3] = CELL_E_MAX
    elif energy == "low":
        cells[:, 3] = rng.integers(1, 4, count)
    else:
        cells[:, 3] = rng.integers(1, CELL_E_MAX + 1, count) >> rng.integers(0, 16, count)
        cells[:, 3] = np.maximum(cells[:, 3], 1)
    cells[:, 4] = rng.integers(0, 4, count)
    return cells


def edge_clusters(rng):
    for row in (0, 1, 31, 60, ROWS - 1):
        for phi in (0, 95, PHIS - 1):
            for layer in (0, 23, LAYERS - 1):
                for e in (1, 2, 255, 256, 32767, 32768, CELL_E_MAX):
                    for count in (1, CELLS_MAX):
                        cells = np.tile(np.array([[row, phi, layer, e, layer % 4]]), (count, 1))
                        yield cells
    for count in (2, 3, 100, CELLS_MAX):
        for energy in ("equal", "max"):
            for spread in ("window", "corners", "high", "free"):
                yield cluster(rng, count, energy, spread)


def random_clusters(rng, total):
    for _ in range(total):
        count = int(rng.choice([1, 2, 3, 5, 10, 49, 300, CELLS_MAX]))
        count = int(rng.integers(1, count + 1))
        energy = str(rng.choice(["random", "equal", "max", "low"]))
        spread = str(rng.choice(["window", "window", "free", "corners", "high"]))
        yield cluster(rng, count, energy, spread)


# CLUSTER TIME
def toa_draw(rng, count):
    kind = rng.random()
    if kind < 0.1:
        return np.zeros(count, dtype=np.int64)
    if kind < 0.25:
        return np.full(count, int(rng.choice([1, 2, 511, 512, 1022, 1023])))
    toa = rng.integers(0, 1024, count)
    if kind < 0.4:
        toa[rng.random(count) < 0.5] = 0
    return toa


def time_edge_clusters(rng):
    for e in (1, 2, 255, 256, 32767, 32768, CELL_E_MAX):
        for toa in (0, 1, 2, 511, 512, 1022, 1023):
            yield np.array([[5, 7, 3, e, 1]]), np.array([toa])
    for count in (2, 3, 100, CELLS_MAX):
        for toa in (0, 1, 1023):
            yield np.tile(np.array([[5, 7, 3, CELL_E_MAX, 1]]), (count, 1)), np.full(count, toa)
        # One timed cell among many untimed ones, at both ends of the range
        for energy in ("max", "random"):
            cells = cluster(rng, count, energy, "window")
            for toa in (1, 1023):
                times = np.zeros(count, dtype=np.int64)
                times[0] = toa
                yield cells, times
            yield cells, np.where(np.arange(count) % 2, 1, 1023)


def time_random_clusters(rng, total):
    for cells in random_clusters(rng, total):
        yield cells, toa_draw(rng, cells.shape[0])


def time_accuracy(total, seed):
    """Worst error of T against double precision, and the number of clusters checked."""
    rng = np.random.default_rng(20261221 + seed)
    worst = (0, 0)
    checked = 0
    for cells, toa in list(time_edge_clusters(rng)) + list(time_random_clusters(rng, total)):
        sums = time_sums(cells, toa)
        got = props.cluster_time(sums["et"], sums["ett"])
        error = int(got) - int(time_reference(cells, toa))
        if sums["et"] == 0:
            assert got == 0, toa
        if abs(error) > abs(worst[0]):
            worst = (error, cells.shape[0])
        checked += 1
    return worst, checked


def main():
    total = int(sys.argv[1]) if len(sys.argv) > 1 else 20000
    # Seed 1 gives the clusters that CI has always checked
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = np.random.default_rng(20261219 + seed)
    worst = {}
    checked = 0
    for cells in list(edge_clusters(rng)) + list(random_clusters(rng, total)):
        got = properties(sums_of(cells))
        want = reference(cells)
        for name in ("mean_row", "mean_phi", "mean_layer", "width_row", "width_phi", "width_layer"):
            error = int(got[name]) - int(want[name])
            if abs(error) > abs(worst.get(name, (0,))[0]):
                worst[name] = (error, cells.shape[0])
            worst.setdefault(name, (0, 0))
        for k in range(3):
            error = int(got["frac"][k]) - int(want["frac"][k])
            key = "frac%d" % k
            if abs(error) > abs(worst.get(key, (0,))[0]):
                worst[key] = (error, cells.shape[0])
            worst.setdefault(key, (0, 0))
        if cells.shape[0] > 0 and (cells[:, :3] == cells[0, :3]).all():
            assert got["width_row"] == got["width_phi"] == got["width_layer"] == 0, cells[0]
        checked += 1
    failed = False
    for name in sorted(worst):
        limit = 2 if name.startswith("width") else 1
        error, count = worst[name]
        status = "ok" if abs(error) <= limit else "FAIL"
        failed |= status == "FAIL"
        print("%-12s worst error %+d LSB (limit %d, cluster of %d cells) %s" % (name, error, limit, count, status))
    print("%d clusters checked" % checked)
    (error, count), timed = time_accuracy(total, seed)
    status = "ok" if abs(error) <= 1 else "FAIL"
    failed |= status == "FAIL"
    print("%-12s worst error %+d LSB (limit 1, cluster of %d cells) %s"
          % ("time", error, count, status))
    print("%d clusters checked for the time" % timed)
    if failed:
        print("FAIL accuracy")
        sys.exit(1)
    print("PASS accuracy")


if __name__ == "__main__":
    main()
