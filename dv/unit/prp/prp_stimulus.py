"""Stimulus and expected records for the property calculator testbench."""

import fractions
import pathlib
import sys
import types

import numpy as np
from abd_model import output

import prp_accuracy

CSUM_FIELDS = (  # name, low bit, width
    ("e", 0, 29), ("ex", 29, 35), ("ex2", 64, 41), ("ey", 105, 37), ("ey2", 142, 45),
    ("el", 187, 35), ("el2", 222, 41), ("er0", 263, 29), ("er1", 292, 29), ("er2", 321, 29),
    ("count", 350, 13), ("first", 363, 6), ("last", 369, 6), ("et", 375, 29), ("ett", 404, 39),
    ("shared", 443, 7),
)
CSUM_WIDTH = 450
RECORD_WIDTH = 256
TOA_MAX = 1023
TIME_CLUSTERS = 20000
SHARED_MAX = 127
SHARED_CLUSTERS = 2000
MODEL_CONFIG = types.SimpleNamespace(tree_count=0, time_mode=1, split_mode=1)


# CLUSTER TIME
# Written from the specification apart from the model, as a cross-check of the model's T: the
# table as an exact rounding of 2^31 / (2^15 + 128i + 64), the leading one by a search, and floor
# divisions on integers.
def _table_value(index):
    value = fractions.Fraction(1 << 31, (1 << 15) + 128 * index + 64)
    return int(value + fractions.Fraction(1, 2))


TIME_TABLE = [_table_value(index) for index in range(256)]


def cluster_time(et, ett):
    if et == 0:
        return 0
    n = max(bit for bit in range(29) if et >> bit & 1)
    m = et * (1 << 23) // (1 << n)
    assert 1 << 23 <= m < 1 << 24
    seed = TIME_TABLE[m // (1 << 15) % 256]
    d = (1 << 39) - m * seed
    r1 = 16 * seed + seed * (d // (1 << 16)) // (1 << 19)
    a = ett * (1 << 14) // (1 << n)
    return min(0xFFFF, (a * r1 + (1 << 27)) // (1 << 28))


def pack(fields, layout):
    word = 0
    for name, low, width in layout:
        value = fields[name]
        assert 0 <= value < (1 << width), (name, value)
        word |= value << low
    return word


def cluster_sums(rng):
    kind = rng.random()
    if kind < 0.04:
        return dict(e=0, ex=0, ex2=0, ey=0, ey2=0, el=0, el2=0, er=[0, 0, 0], count=0, first=0, last=0,
                    et=0, ett=0)
    if kind < 0.3:
        cells = next(iter(prp_accuracy.random_clusters(rng, 1)))
    else:
        count = int(rng.integers(1, 60))
        cells = prp_accuracy.cluster(rng, count, str(rng.choice(["random", "equal", "max", "low"])),
                                     str(rng.choice(["window", "free", "corners", "high"])))
    sums = prp_accuracy.sums_of(cells)
    sums["count"] = cells.shape[0]
    sums["first"] = int(cells[:, 2].min())
    sums["last"] = int(cells[:, 2].max())
    sums["et"] = sums["ett"] = 0
    return sums


def edge_sums(rng):
    # One single-cell cluster per entry of the reciprocal seed table: energies 256 to 511 have
    # their leading one at bit 8, so the eight bits below it are the table index.
    table_sweep = [np.array([[5, 7, 3, e, 1]]) for e in range(256, 512)]
    for cells in list(prp_accuracy.edge_clusters(rng)) + table_sweep:
        sums = prp_accuracy.sums_of(cells)
        sums["count"] = cells.shape[0]
        sums["first"] = int(cells[:, 2].min())
        sums["last"] = int(cells[:, 2].max())
        sums["et"] = sums["ett"] = 0
        yield sums


def timed_sums(cells, toa):
    sums = prp_accuracy.sums_of(cells)
    sums["count"] = cells.shape[0]
    sums["first"] = int(cells[:, 2].min())
    sums["last"] = int(cells[:, 2].max())
    e = cells[:, 3].astype(object)
    timed = toa > 0
    sums["et"] = int(e[timed].sum())
    sums["ett"] = int((e[timed] * toa[timed].astype(object)).sum())
    return sums


def toa_of(rng, count):
    kind = rng.choice(["random", "partly", "none", "narrow", "ends"], p=[0.4, 0.3, 0.04, 0.16, 0.1])
    if kind == "none":
        return np.zeros(count, dtype=np.int64)
    if kind == "narrow":
        centre = int(rng.integers(1, TOA_MAX + 1))
        toa = np.clip(centre + rng.integers(-4, 5, count), 1, TOA_MAX)
    elif kind == "ends":
        toa = rng.choice([1, TOA_MAX], count)
    else:
        toa = rng.integers(1, TOA_MAX + 1, count)
    if kind == "partly":
        toa[rng.random(count) < rng.random()] = 0
    return toa


def time_edge_sums(rng):
    """Edge clusters of the cluster time: one timed cell, the largest energies, no timed cell."""
    cell = np.array([[20, 100, 10, 0, 1]])
    for toa in (1, TOA_MAX):
        for e in (1, 2, 3, 255, 256, 32767, 32768, 65535):
            cells = cell.copy()
            cells[0, 3] = e
            yield timed_sums(cells, np.array([toa]))
            # The same timed cell among untimed ones
            others = prp_accuracy.cluster(rng, 40, "max", "window")
            yield timed_sums(np.vstack([cells, others]), np.array([toa] + [0] * 40))
        for count in (2, 100, prp_accuracy.CELLS_MAX):
            cells = prp_accuracy.cluster(rng, count, "max", "window")
            yield timed_sums(cells, np.full(count, toa))
    for count in (1, 3, prp_accuracy.CELLS_MAX):
        cells = prp_accuracy.cluster(rng, count, "max", "corners")
        yield timed_sums(cells, np.zeros(count, dtype=np.int64))
        yield timed_sums(cells, rng.integers(1, TOA_MAX + 1, count))
    # Every seed table entry for the timed energy: 256 to 511 lead at bit 8
    for et in range(256, 512):
        cells = np.array([[5, 7, 3, et, 1], [6, 8, 3, 999, 2]])
        yield timed_sums(cells, np.array([int(rng.integers(1, TOA_MAX + 1)), 0]))


def time_random_sums(rng, total):
    for cells in prp_accuracy.random_clusters(rng, total):
        yield timed_sums(cells, toa_of(rng, cells.shape[0]))


def time_limit_sums(rng, total):
    """Sums beyond any real cluster: E*t above 1023 Et, where T is limited to 0xFFFF, and E*t
    without Et, where T is 0."""
    for index in range(total):
        sums = cluster_sums(rng)
        sums["et"] = max(1, int(rng.integers(0, 1 << 29)) >> int(rng.integers(0, 29)))
        sums["ett"] = int(rng.integers(0, 1 << 39)) >> int(rng.integers(0, 20))
        if index % 8 == 0:
            sums["et"] = 0
        yield sums


def shared_sums(rng, total):
    """Clusters of the split mode: shared counts from 0 to the saturated 127, with and without
    timed cells, and the counts of the edges on clusters of one cell and of the most cells."""
    for cells in prp_accuracy.random_clusters(rng, total):
        count = cells.shape[0]
        kind = rng.random()
        if kind < 0.5:
            shared = int(rng.integers(0, min(count, SHARED_MAX) + 1))
        elif kind < 0.9:
            shared = int(rng.choice([0, 1, 2, 63, 64, 126, SHARED_MAX]))
        else:
            shared = min(count, SHARED_MAX)
        sums = timed_sums(cells, toa_of(rng, count) if rng.random() < 0.3 else np.zeros(count, dtype=np.int64))
        sums["shared"] = shared
        yield sums
    for count in (1, 2, prp_accuracy.CELLS_MAX):
        cells = prp_accuracy.cluster(rng, count, "max", "window")
        for shared in (0, 1, min(count, SHARED_MAX)):
            sums = timed_sums(cells, np.zeros(count, dtype=np.int64))
            sums["shared"] = shared
            yield sums


def record(sums, cluster_id):
    props = prp_accuracy.properties(sums)
    time = props["time"]
    assert time == cluster_time(sums["et"], sums["ett"]), ("model T differs", sums["et"], sums["ett"])
    shared = sums.get("shared", 0)
    lanes = [
        (1 << 63) | (cluster_id << 56) | (props["time_valid"] << 55) | (shared << 48) | (sums["count"] << 32)
        | sums["e"],
        (props["mean_row"] << 48) | (props["mean_phi"] << 32) | (props["mean_layer"] << 16),
        (props["frac"][0] << 48) | (props["frac"][1] << 32) | (props["frac"][2] << 16)
        | (sums["first"] << 6) | sums["last"],
        (props["width_row"] << 48) | (props["width_phi"] << 32) | (props["width_layer"] << 16) | time,
    ]
    value = sum(lane << (64 * k) for k, lane in enumerate(lanes))
    # prp has no tree score and no mode of its own, so the model's record is taken with no trees and
    # both modes set, which gives time valid from Et alone and the shared count as it is
    model = output.cluster_record(cluster_id, types.SimpleNamespace(
        E=sums["e"], Ex=sums["ex"], Ex2=sums["ex2"], Ey=sums["ey"], Ey2=sums["ey2"], El=sums["el"],
        El2=sums["el2"], Er=sums["er"], count=sums["count"], first=sums["first"], last=sums["last"],
        Et=sums["et"], Ett=sums["ett"], shared=shared), MODEL_CONFIG)
    assert value == model, ("record differs from the model's", cluster_id, sums)
    return value


def csum_word(sums):
    fields = dict(sums)
    fields.setdefault("shared", 0)
    fields["er0"], fields["er1"], fields["er2"] = sums["er"]
    return pack(fields, CSUM_FIELDS)


IDLE = "0 0000 00 0 0 0 0000 00 00000000 000"


class Cycle:
    """One input cycle: an optional cluster group and an optional event end."""

    def __init__(self):
        self.group = None     # (stimulus fields, expected line)
        self.end = None       # (stimulus fields, expected line)

    def stimulus(self):
        group = self.group[0] if self.group else "0 0000 00 0 0"
        end = self.end[0] if self.end else "0 0000 00 00000000 000"
        return group + " " + end

    def expected(self):
        # An end beside a group belongs to the previous event, so it comes first
        return [item[1] for item in (self.end, self.group) if item]


def event_groups(rng, edges, seq, clusters, gaps, source=None):
    """The cluster groups of one event, each followed by a random number of idle cycles."""
    cycles = []
    for base in range(0, clusters, 4):
        lanes = min(4, clusters - base)
        words = []
        records = []
        for lane in range(4):
            if lane < lanes:
                if source is not None:
                    sums = next(source)
                else:
                    sums = edges.pop() if edges else cluster_sums(rng)
                words.append(csum_word(sums))
                records.append(record(sums, base + lane))
            else:
                words.append(int(rng.integers(0, 1 << 62)) << 300)
                records.append(0)
        lane_valid = (1 << lanes) - 1
        csum = sum(word << (CSUM_WIDTH * k) for k, word in enumerate(words))
        recs = sum(rec << (RECORD_WIDTH * k) for k, rec in enumerate(records))
        cycles.append(Cycle())
        cycles[-1].group = ("1 %04x %02x %x %x" % (seq, base, lane_valid, csum),
                            "%04x %02x %x %x" % (seq, base, lane_valid, recs))
        cycles += [Cycle() for _ in range(int(rng.choice(gaps)))]
    return cycles


def event_end(rng, seq, clusters):
    unclustered = int(rng.integers(0, 1 << 32))
    flags = int(rng.integers(0, 1 << 10))
    count = clusters & 0xFF
    return ("1 %04x %02x %08x %03x" % (seq, count, unclustered, flags),
            "E %04x %02x %08x %03x" % (seq, count, unclustered, flags))


def spaced_events(rng, edges, seq, events):
    """Events a whole period (at least 54 cycles) apart, as in a sparse run."""
    cycles = []
    for event in range(events):
        if event < 4:
            clusters = 128
        else:
            clusters = int(rng.choice([0, 1, 3, 4, 5, 17, 64, 127, 128]))
        lines = event_groups(rng, edges, seq, clusters, [0, 0, 0, 1, 2])
        end = event_end(rng, seq, clusters)
        period = max(len(lines) + 1, int(rng.integers(54, 80)))
        lines += [Cycle() for _ in range(period - 1 - len(lines))]
        lines.append(Cycle())
        lines[-1].end = end
        cycles += lines
        seq = (seq + 1) & 0xFFFF
    return cycles, seq


def crowded_events(rng, edges, seq, events):
    """Events whose ends come late, so ends fall on consecutive cycles or beside the next groups."""
    cycles = []
    pending_end = None
    for _ in range(events):
        clusters = int(rng.choice([0, 0, 0, 1, 4, 5, 9, 17, 32]))
        lines = event_groups(rng, edges, seq, clusters, [0, 0, 0, 0, 1])
        if pending_end is not None:
            if not lines or rng.random() >= 0.6:
                lines.insert(0, Cycle())
            lines[0].end = pending_end
        cycles += lines
        pending_end = event_end(rng, seq, clusters)
        seq = (seq + 1) & 0xFFFF
    cycles.append(Cycle())
    cycles[-1].end = pending_end
    return cycles, seq


def timed_events(rng, seq, source, clusters):
    """Full events of timed clusters, groups mostly back to back, each end right after its groups."""
    cycles = []
    timed = 0
    while clusters > 0:
        count = min(128, clusters)
        cycles += event_groups(rng, [], seq, count, [0, 0, 0, 0, 1], source)
        cycles.append(Cycle())
        cycles[-1].end = event_end(rng, seq, count)
        clusters -= count
        timed += count
        seq = (seq + 1) & 0xFFFF
    return cycles, seq, timed


def main():
    out = pathlib.Path(sys.argv[1])
    events = int(sys.argv[2]) if len(sys.argv) > 2 else 60
    # Seed 1 gives the stimulus that CI has always run
    seed = int(sys.argv[3]) if len(sys.argv) > 3 else 1
    rng = np.random.default_rng(6 + seed)
    edges = list(edge_sums(rng))
    seq = int(rng.integers(0, 1 << 16))
    cycles, seq = spaced_events(rng, edges, seq, events)
    crowded, seq = crowded_events(rng, edges, seq, 2 * events)
    cycles += [Cycle() for _ in range(20)] + crowded

    # Timed clusters after the release cases, which keep Et = 0 as with TIME_MODE clear
    time_rng = np.random.default_rng(1022 + seed)
    time_sums = list(time_edge_sums(time_rng)) + list(time_random_sums(time_rng, TIME_CLUSTERS)) \
        + list(time_limit_sums(time_rng, 400))
    timed, seq, timed_count = timed_events(time_rng, seq, iter(time_sums), len(time_sums))
    cycles += [Cycle() for _ in range(20)] + timed

    # Shared counts of the split mode after the timed clusters, which keep them at 0 as with
    # SPLIT_MODE clear
    shared_rng = np.random.default_rng(2047 + seed)
    split_sums = list(shared_sums(shared_rng, SHARED_CLUSTERS))
    split, seq, split_count = timed_events(shared_rng, seq, iter(split_sums), len(split_sums))
    cycles += [Cycle() for _ in range(20)] + split
    with_shared = sum(1 for sums in split_sums if sums["shared"] > 0)
    saturated = sum(1 for sums in split_sums if sums["shared"] == SHARED_MAX)
    time_valid = sum(1 for sums in time_sums if sums["et"] > 0)
    stimulus = [cycle.stimulus() for cycle in cycles]
    expected = [line for cycle in cycles for line in cycle.expected()]
    back_to_back = sum(1 for first, second in zip(cycles, cycles[1:]) if first.end and second.end)
    shared = sum(1 for cycle in cycles if cycle.end and cycle.group)
    (out / "prp_stimulus.txt").write_text("\n".join(stimulus) + "\n")
    (out / "prp_expected.txt").write_text("\n".join(expected) + "\n")
    print("%d cycles, %d expected transfers, %d back-to-back ends, %d ends beside a group, "
          "edge clusters left %d" % (len(stimulus), len(expected), back_to_back, shared, len(edges)))
    print("%d timed clusters, %d with time valid" % (timed_count, time_valid))
    print("%d split-mode clusters, %d with shared cells, %d saturated" % (split_count, with_shared, saturated))


if __name__ == "__main__":
    main()
