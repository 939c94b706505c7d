"""Stimulus and expected records for the property calculator testbench."""

import pathlib
import sys

import numpy as np

import prp_accuracy

CSUM_FIELDS = (  # name, low bit, width
    ("e", 0, 29), ("ex", 29, 35), ("ex2", 64, 41), ("ey", 105, 37), ("ey2", 142, 45),
    ("el", 187, 35), ("el2", 222, 41), ("er0", 263, 29), ("er1", 292, 29), ("er2", 321, 29),
    ("count", 350, 13), ("first", 363, 6), ("last", 369, 6),
)
CSUM_WIDTH = 375
RECORD_WIDTH = 256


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
        return dict(e=0, ex=0, ex2=0, ey=0, ey2=0, el=0, el2=0, er=[0, 0, 0], count=0, first=0, last=0)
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
        yield sums


def record(sums, cluster_id):
    props = prp_accuracy.properties(sums)
    lanes = [
        (1 << 63) | (cluster_id << 56) | (sums["count"] << 32) | sums["e"],
        (props["mean_row"] << 48) | (props["mean_phi"] << 32) | (props["mean_layer"] << 16),
        (props["frac"][0] << 48) | (props["frac"][1] << 32) | (props["frac"][2] << 16)
        | (sums["first"] << 6) | sums["last"],
        (props["width_row"] << 48) | (props["width_phi"] << 32) | (props["width_layer"] << 16),
    ]
    return sum(lane << (64 * k) for k, lane in enumerate(lanes))


def csum_word(sums):
    fields = dict(sums)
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


def event_groups(rng, edges, seq, clusters, gaps):
    """The cluster groups of one event, each followed by a random number of idle cycles."""
    cycles = []
    for base in range(0, clusters, 4):
        lanes = min(4, clusters - base)
        words = []
        records = []
        for lane in range(4):
            if lane < lanes:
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


def main():
    out = pathlib.Path(sys.argv[1])
    events = int(sys.argv[2]) if len(sys.argv) > 2 else 60
    rng = np.random.default_rng(7)
    edges = list(edge_sums(rng))
    seq = int(rng.integers(0, 1 << 16))
    cycles, seq = spaced_events(rng, edges, seq, events)
    crowded, seq = crowded_events(rng, edges, seq, 2 * events)
    cycles += [Cycle() for _ in range(20)] + crowded
    stimulus = [cycle.stimulus() for cycle in cycles]
    expected = [line for cycle in cycles for line in cycle.expected()]
    back_to_back = sum(1 for first, second in zip(cycles, cycles[1:]) if first.end and second.end)
    shared = sum(1 for cycle in cycles if cycle.end and cycle.group)
    (out / "prp_stimulus.txt").write_text("\n".join(stimulus) + "\n")
    (out / "prp_expected.txt").write_text("\n".join(expected) + "\n")
    print("%d cycles, %d expected transfers, %d back-to-back ends, %d ends beside a group, "
          "edge clusters left %d" % (len(stimulus), len(expected), back_to_back, shared, len(edges)))


if __name__ == "__main__":
    main()
