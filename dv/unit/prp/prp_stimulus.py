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
    for cells in prp_accuracy.edge_clusters(rng):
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


def main():
    out = pathlib.Path(sys.argv[1])
    events = int(sys.argv[2]) if len(sys.argv) > 2 else 60
    rng = np.random.default_rng(7)
    edges = list(edge_sums(rng))
    stimulus = []
    expected = []
    seq = int(rng.integers(0, 1 << 16))
    for event in range(events):
        if event < 4:
            clusters = 128
        else:
            clusters = int(rng.choice([0, 1, 3, 4, 5, 17, 64, 127, 128]))
        cycle_lines = []
        base = 0
        while base < clusters:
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
            cycle_lines.append("1 %04x %02x %x %x 0 0000 00 00000000 000" % (seq, base, lane_valid, csum))
            expected.append("%04x %02x %x %x" % (seq, base, lane_valid, recs))
            base += 4
            for _ in range(int(rng.choice([0, 0, 0, 1, 2]))):
                cycle_lines.append("0 0000 00 0 0 0 0000 00 00000000 000")
        unclustered = int(rng.integers(0, 1 << 32))
        flags = int(rng.integers(0, 1 << 10))
        count = clusters & 0xFF
        # Event ends are a whole period apart, at least 54 cycles
        period = max(len(cycle_lines) + 1, int(rng.integers(54, 80)))
        cycle_lines += ["0 0000 00 0 0 0 0000 00 00000000 000"] * (period - 1 - len(cycle_lines))
        cycle_lines.append("0 0000 00 0 0 1 %04x %02x %08x %03x" % (seq, count, unclustered, flags))
        expected.append("E %04x %02x %08x %03x" % (seq, count, unclustered, flags))
        stimulus += cycle_lines
        seq = (seq + 1) & 0xFFFF
    (out / "prp_stimulus.txt").write_text("\n".join(stimulus) + "\n")
    (out / "prp_expected.txt").write_text("\n".join(expected) + "\n")
    print("%d cycles, %d expected transfers, edge clusters left %d" % (len(stimulus), len(expected), len(edges)))


if __name__ == "__main__":
    main()
