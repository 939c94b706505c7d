"""Cycle stimulus and expected outputs, with scores from the specified tree rules."""

import argparse
import pathlib
import random

TREES = 32
NODES = 15
LEAVES = 16
FEATURES = 12
LATENCY = 6                 # s_prp_* to m_bdt_*
TREE_BASE = 0x0800          # word address of TREE_NODE[0][0]
CS_WIDTH = 134
CS_TREE_COUNT = 128         # low bit of TREE_COUNT in the scalar vector
RECORD_BITS = 256
SCORE_LOW = 64              # lane 1, bits 15:0
TIME_VALID_BIT = 55         # lane 0
TIME_LARGEST = 1023 << 6    # T of a cluster whose every timed cell has ToA 1023


# TREE RULES
def sign12(value):
    return value - 0x1000 if value & 0x800 else value


def features_of(fields):
    return [
        fields["mean_row"], fields["mean_phi"], fields["mean_layer"],
        fields["frac0"], fields["frac1"], fields["frac2"],
        fields["width_row"], fields["width_phi"], fields["width_layer"],
        min(fields["energy"], 0xFFFF), fields["count"], layer_spread(fields),
    ]


def layer_spread(fields):
    return max(fields["last"] - fields["first"], 0)


class Table:
    """One bank: per node a feature index and a threshold, per leaf a 12-bit pattern."""

    def __init__(self):
        self.feature = [[0] * NODES for _ in range(TREES)]
        self.threshold = [[0] * NODES for _ in range(TREES)]
        self.leaf = [[0] * LEAVES for _ in range(TREES)]

    def copy(self):
        other = Table()
        other.feature = [row[:] for row in self.feature]
        other.threshold = [row[:] for row in self.threshold]
        other.leaf = [row[:] for row in self.leaf]
        return other

    def read(self, address):
        """(hit, data) of a configuration read at a word address."""
        offset = address - TREE_BASE
        if not 0 <= offset < 32 * TREES:
            return False, 0
        tree, word = offset >> 5, offset & 31
        if word < NODES:
            return True, self.threshold[tree][word] | (self.feature[tree][word] << 16)
        if word >= 16:
            return True, self.leaf[tree][word - 16]
        return False, 0

    def write(self, address, data):
        offset = address - TREE_BASE
        if not 0 <= offset < 32 * TREES:
            return
        tree, word = offset >> 5, offset & 31
        if word < NODES:
            self.threshold[tree][word] = data & 0xFFFF
            self.feature[tree][word] = (data >> 16) & 0xF
        elif word >= 16:
            self.leaf[tree][word - 16] = data & 0xFFF

    def score(self, values, count, stats):
        total = 0
        for tree in range(count):
            node = 0
            while node < NODES:
                value = values[self.feature[tree][node]]
                threshold = self.threshold[tree][node]
                if value == threshold:
                    stats["equal"] += 1
                node = 2 * node + (2 if value > threshold else 1)
            total += sign12(self.leaf[tree][node - NODES])
        if total > 0x7FFF:
            stats["positive"] += 1
        if total < -0x8000:
            stats["negative"] += 1
        return max(-0x8000, min(0x7FFF, total))


# RECORDS
def random_layers(rng):
    """First and last layer with last below, equal to or above first, and the empty cluster."""
    kind = rng.choice(["below", "equal", "above", "above", "empty"])
    if kind == "empty":
        return 0, 0
    first = rng.randrange(0, 47)
    if kind == "equal":
        return first, first
    last = rng.randrange(0, 47)
    while (last < first) != (kind == "below") or last == first:
        first, last = rng.randrange(0, 47), rng.randrange(0, 47)
    return first, last


def random_fields(rng):
    first, last = random_layers(rng)
    return {
        "id": rng.randrange(0, 128),
        "count": rng.choice([1, rng.randrange(1, 64), rng.randrange(1, 8192)]),
        "energy": rng.choice([rng.randrange(0, 0x10000), rng.randrange(0, 1 << 29), 0xFFFF,
                              0x10000]),
        "mean_row": rng.randrange(0, 64 << 8),
        "mean_phi": rng.randrange(0, 192 << 8),
        "mean_layer": rng.randrange(0, 47 << 8),
        "frac0": rng.randrange(0, 0x8001),
        "frac1": rng.randrange(0, 0x8001),
        "frac2": rng.randrange(0, 0x8001),
        "width_row": rng.randrange(0, 0x10000),
        "width_phi": rng.randrange(0, 0x10000),
        "width_layer": rng.randrange(0, 0x10000),
        "first": first,
        "last": last,
    }


def time_fields(rng):
    """Time valid and T of a cluster record: a random u10.6 time from ToA 1 to 1023, with its
    ends, or both zero as in a cluster without a timed cell."""
    if rng.random() < 0.4:
        return {"time_valid": 0, "time": 0}
    time = rng.choice([rng.randrange(1 << 6, TIME_LARGEST + 1), 1 << 6, TIME_LARGEST])
    return {"time_valid": 1, "time": time}


def record_word(fields):
    lanes = [
        (1 << 63) | (fields["id"] << 56) | (fields.get("time_valid", 0) << TIME_VALID_BIT)
        | (fields["count"] << 32) | fields["energy"],
        (fields["mean_row"] << 48) | (fields["mean_phi"] << 32) | (fields["mean_layer"] << 16),
        (fields["frac0"] << 48) | (fields["frac1"] << 32) | (fields["frac2"] << 16)
        | (fields["first"] << 6) | fields["last"],
        (fields["width_row"] << 48) | (fields["width_phi"] << 32) | (fields["width_layer"] << 16)
        | fields.get("time", 0),
    ]
    return sum(lane << (64 * index) for index, lane in enumerate(lanes))


def with_score(word, score):
    mask = 0xFFFF << SCORE_LOW
    return (word & ~mask) | ((score & 0xFFFF) << SCORE_LOW)


# TABLES
def random_table(rng, pool, leaf_kind="random"):
    """Thresholds are drawn from the feature values of a pool of records, so that both children
    are taken and some clusters land exactly on a threshold."""
    table = Table()
    for tree in range(TREES):
        for node in range(NODES):
            feature = rng.randrange(0, FEATURES)
            value = features_of(rng.choice(pool))[feature]
            table.feature[tree][node] = feature
            table.threshold[tree][node] = max(0, min(0xFFFF, value + rng.choice([0, 0, -1, 1])))
        for leaf in range(LEAVES):
            if leaf_kind == "random":
                value = rng.randrange(-2048, 2048)
            elif leaf_kind == "extreme":
                value = rng.choice([-2048, 2047])
            elif leaf_kind == "high":
                value = 2047
            else:
                value = -2048
            table.leaf[tree][leaf] = value & 0xFFF
    return table


def edge_table(rng, pool, sign):
    """Sixteen trees whose leaves all hold the extreme value and a seventeenth near zero, so the
    sum with 17 trees lies within a few units of the saturation point."""
    table = random_table(rng, pool)
    for tree in range(16):
        table.leaf[tree] = [(2047 if sign > 0 else -2048) & 0xFFF] * LEAVES
    for leaf in range(LEAVES):
        near = [14, 15, 16, 17] if sign > 0 else [-1, 0, 1]
        table.leaf[16][leaf] = rng.choice(near) & 0xFFF
    return table


def table_words(table):
    for tree in range(TREES):
        for node in range(NODES):
            yield (TREE_BASE + 32 * tree + node,
                   table.threshold[tree][node] | (table.feature[tree][node] << 16))
        for leaf in range(LEAVES):
            yield TREE_BASE + 32 * tree + 16 + leaf, table.leaf[tree][leaf]


# CYCLES
class Line:
    def __init__(self):
        self.rst = 0
        self.sch = None             # (seq, epoch)
        self.group = None           # (seq, base, lanes, records)
        self.end = None             # (seq, count, unclustered, flags)
        self.cfg = None             # (write, address, data, bank)
        self.copy = None            # bank
        self.garbage = 0


class Builder:
    def __init__(self, rng, time_rng):
        self.rng = rng
        self.time_rng = time_rng
        self.lines = []
        self.pool = [random_fields(rng) for _ in range(64)]
        self.counts = [0, 0]        # TREE_COUNT of each bank, per line
        self.count_lines = []

    def line(self):
        item = Line()
        item.garbage = self.rng.getrandbits(4 * RECORD_BITS)
        self.lines.append(item)
        self.count_lines.append(tuple(self.counts))
        return item

    def idle(self, cycles):
        for _ in range(cycles):
            self.line()

    def reset(self, cycles):
        for _ in range(cycles):
            self.line().rst = 1

    def write_table(self, bank, table):
        for address, data in table_words(table):
            self.line().cfg = (1, address, data, bank)

    def read_all(self, bank):
        for address in range(TREE_BASE - 1, TREE_BASE + 32 * TREES + 1):
            self.line().cfg = (0, address, self.rng.getrandbits(32), bank)

    def first_word(self, seq, epoch):
        self.line().sch = (seq, epoch)

    def fields(self):
        if self.rng.random() < 0.5:
            return dict(self.rng.choice(self.pool))
        return random_fields(self.rng)

    def groups(self, seq, clusters, gaps=(0,), start=0, writes=None):
        """Groups of IDs start to clusters - 1; writes, if given, go one per cycle beside them."""
        first = len(self.lines)
        for base in range(start, clusters, 4):
            lanes = min(4, clusters - base)
            lane_valid = (1 << lanes) - 1
            if self.rng.random() < 0.1:
                lane_valid &= ~(1 << self.rng.randrange(0, lanes))
                lane_valid = lane_valid or 1
            records = []
            for lane in range(4):
                if lane_valid >> lane & 1:
                    fields = self.fields()
                    fields["id"] = (base + lane) & 0x7F
                    fields.update(time_fields(self.time_rng))
                    records.append(fields)
                else:
                    records.append(self.rng.getrandbits(RECORD_BITS) & ~(1 << 63))
            self.line().group = (seq, base & 0x7F, lane_valid, records)
            self.idle(self.rng.choice(gaps))
        if writes is not None:
            for item in self.lines[first:]:
                item.cfg = next(writes, None)

    def end(self, seq, clusters, beside=False):
        item = self.lines[-1] if beside else self.line()
        item.end = (seq, clusters & 0xFF, self.rng.getrandbits(32), self.rng.getrandbits(10))

    def event(self, seq, epoch, clusters, gaps=(0, 0, 1, 3)):
        self.first_word(seq, epoch)
        self.idle(self.rng.randrange(2, 12))
        self.groups(seq, clusters, gaps)
        self.end(seq, clusters)
        self.idle(LATENCY + 1)


# REFERENCE
def reference(builder, stats):
    """Expected outputs per line, and stimulus lines, from the tables as written."""
    lines = builder.lines
    total = len(lines) + LATENCY + 2
    out = [None] * total
    answers = [(0, 0)] * total
    banks = [Table(), Table()]
    epochs = [0] * 4
    for index, item in enumerate(lines):
        if item.rst:
            banks = [Table(), Table()]
            epochs = [0] * 4
            continue
        killed = any(lines[later].rst for later in range(index, min(index + LATENCY, len(lines))))
        counts = builder.count_lines[index]
        if item.group and not killed:
            seq, base, lane_valid, records = item.group
            epoch = epochs[seq & 3]
            words = []
            for lane, fields in enumerate(records):
                if lane_valid >> lane & 1:
                    score = banks[epoch].score(features_of(fields), counts[epoch], stats)
                    words.append(with_score(record_word(fields), score))
                    stats["records"] += 1
                    if fields["last"] < fields["first"]:
                        stats["last_below"] += 1
                    elif fields["last"] == fields["first"]:
                        stats["last_equal"] += 1
                    else:
                        stats["last_above"] += 1
                    stats["epoch%d" % epoch] += 1
                    if fields.get("time_valid"):
                        stats["timed"] += 1
                        stats["time_ones"] |= fields["time"]
                        stats["time_zeros"] |= ~fields["time"] & 0xFFFF
                    else:
                        stats["untimed"] += 1
                    stats["count%d" % counts[epoch]] = stats.get("count%d" % counts[epoch], 0) + 1
                else:
                    words.append(fields)
            out[index + LATENCY] = ("group", seq, base, lane_valid, words)
        if item.end and not killed:
            previous = out[index + LATENCY]
            out[index + LATENCY] = ("both", previous, item.end) if previous else ("end", item.end)
        if item.cfg:
            write, address, data, bank = item.cfg
            hit, value = banks[bank].read(address)
            answers[index + 1] = (int(hit), 0 if write else value)
            if write:
                banks[bank].write(address, data)
                stats["writes"] += 1
            else:
                stats["reads"] += 1
        if item.copy is not None:
            banks[item.copy] = banks[1 - item.copy].copy()
        if item.sch:
            seq, epoch = item.sch
            epochs[seq & 3] = epoch
    return out, answers


def stimulus_text(builder):
    text = []
    for index, item in enumerate(builder.lines):
        counts = builder.count_lines[index]
        sch = "1 1 %04x %x" % item.sch if item.sch else "0 0 0000 0"
        if item.group:
            seq, base, lane_valid, records = item.group
            word = 0
            for lane, fields in enumerate(records):
                lane_word = record_word(fields) if isinstance(fields, dict) else fields
                word |= lane_word << (RECORD_BITS * lane)
            group = "1 %04x %02x %x %0256x" % (seq, base, lane_valid, word)
        else:
            group = "0 %04x 00 %x %0256x" % (builder.rng.getrandbits(16), builder.rng.getrandbits(4),
                                             item.garbage)
        end = "1 %04x %02x %08x %03x" % item.end if item.end else "0 0000 00 00000000 000"
        if item.cfg:
            cfg = "1 %x %04x %08x %x 0" % item.cfg
        elif item.copy is not None:
            cfg = "0 0 0000 00000000 %x 1" % item.copy
        else:
            cfg = "0 0 0000 00000000 0 0"
        scalars = []
        for bank in range(2):
            filler = builder.filler[bank]
            scalars.append("%034x" % ((filler & ~(0x3F << CS_TREE_COUNT))
                                      | (counts[bank] << CS_TREE_COUNT)))
        text.append(" ".join([str(item.rst), sch, group, end, cfg] + scalars))
    return "\n".join(text) + "\n"


def expected_text(out, answers):
    text = []
    for index in range(len(out)):
        item = out[index]
        group = "0 0000 00 0 %0256x" % 0
        end = "0 0000 00 00000000 000"
        if item and item[0] == "both":
            _, previous, finished = item
            item = previous
            end = "1 %04x %02x %08x %03x" % finished
        if item and item[0] == "group":
            _, seq, base, lane_valid, words = item
            word = sum(lane_word << (RECORD_BITS * lane) for lane, lane_word in enumerate(words))
            group = "1 %04x %02x %x %0256x" % (seq, base, lane_valid, word)
        elif item and item[0] == "end":
            end = "1 %04x %02x %08x %03x" % item[1]
        hit, data = answers[index]
        text.append("%s %s %x %08x" % (group, end, hit, data))
    return "\n".join(text) + "\n"


# SCENARIO
def build(rng, time_rng):
    builder = Builder(rng, time_rng)
    builder.filler = [rng.getrandbits(CS_WIDTH), rng.getrandbits(CS_WIDTH)]
    pool = builder.pool

    # Access on the first cycle after reset, then a write on the next
    builder.reset(4)
    builder.line().cfg = (0, TREE_BASE + 16, 0, 0)
    builder.line().cfg = (1, TREE_BASE + 32 * 5 + 3, 0x7ABCD, 1)
    builder.line().cfg = (0, TREE_BASE + 32 * 5 + 3, 0, 1)
    builder.idle(3)

    # Both banks loaded and read back whole
    table_a = random_table(rng, pool)
    table_b = random_table(rng, pool)
    builder.write_table(0, table_a)
    builder.write_table(1, table_b)
    builder.read_all(0)
    builder.read_all(1)

    # Tree counts 32, 17, 1 and 0 on epoch 0
    seq = 0x1230
    for count in (32, 17, 1, 0):
        builder.counts[0] = count
        builder.idle(2)
        builder.event(seq, 0, rng.choice([5, 16, 32]))
        seq += 1

    # A commit with events in flight: the last old event ends beside the first new group
    builder.counts[0] = 32
    builder.counts[1] = 32
    builder.idle(2)
    builder.first_word(seq, 0)
    builder.first_word(seq + 1, 1)
    builder.idle(3)
    builder.groups(seq, 24)
    builder.groups(seq + 1, 4)
    builder.end(seq, 24, beside=True)
    builder.groups(seq + 1, 24, gaps=(0, 1), start=4)
    builder.end(seq + 1, 24)
    builder.idle(LATENCY + 1)
    seq += 2

    # The old bank refilled from the active one, then rewritten while the new epoch runs
    builder.line().copy = 0
    for address in (TREE_BASE, TREE_BASE + 16, TREE_BASE + 32 * 31 + 14, TREE_BASE + 32 * 31 + 31):
        builder.line().cfg = (0, address, 0, 0)
    builder.first_word(seq, 1)
    builder.idle(2)
    table_c = random_table(rng, pool)
    writes = ((1, address, data, 0) for address, data in table_words(table_c))
    builder.groups(seq, 128, gaps=(0, 1, 2, 8), writes=writes)
    builder.end(seq, 128)
    seq += 1
    for write in writes:
        builder.line().cfg = write
    builder.idle(LATENCY + 1)
    builder.event(seq, 0, 64)
    seq += 1

    # Saturation both ways, with every leaf at its extreme and near the saturation point
    cases = [
        ("high", 32), ("low", 32), ("extreme", 17), ("extreme", 32), ("edge+", 17), ("edge-", 17),
        ("edge+", 16), ("edge-", 16),
    ]
    bank = 0
    for kind, count in cases:
        if kind.startswith("edge"):
            table = edge_table(rng, pool, 1 if kind == "edge+" else -1)
        else:
            table = random_table(rng, pool, kind)
        builder.write_table(bank, table)
        builder.counts[bank] = count
        builder.idle(1)
        builder.event(seq, bank, 32)
        seq += 1
        bank = 1 - bank

    # Random runs of events that alternate epochs, each table written while its bank is idle
    for round_index in range(6):
        builder.write_table(bank, random_table(rng, pool, rng.choice(["random", "random",
                                                                       "extreme"])))
        builder.counts[bank] = rng.choice([0, 1, 17, 31, 32, rng.randrange(0, 33)])
        for _ in range(rng.randrange(2, 5)):
            builder.event(seq, bank, rng.choice([0, 1, 3, 4, 7, 32, 64, 128]))
            seq = (seq + 1) & 0xFFFF
        bank = 1 - bank

    # Reset with groups in flight, then traffic on the first cycle after it ends
    builder.first_word(seq, bank)
    builder.idle(2)
    builder.groups(seq, 16)
    builder.reset(2)
    builder.counts[0] = 32
    builder.line().group = (seq, 0, 0xF, [builder.fields() for _ in range(4)])
    builder.lines[-1].cfg = (0, TREE_BASE + 32 * 2 + 20, 0, 1)
    builder.groups(seq, 12, start=4)
    builder.end(seq, 12)
    builder.idle(LATENCY + 2)
    return builder


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    # The time fields have a generator of their own, so the other draws of a seed stay the same
    rng = random.Random(args.seed)
    builder = build(rng, random.Random("time %d" % args.seed))
    stats = {"equal": 0, "positive": 0, "negative": 0, "records": 0, "writes": 0, "reads": 0,
             "epoch0": 0, "epoch1": 0, "last_below": 0, "last_equal": 0, "last_above": 0,
             "timed": 0, "untimed": 0, "time_ones": 0, "time_zeros": 0}
    out, answers = reference(builder, stats)
    folder = pathlib.Path(args.folder)
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "bdt_stimulus.txt").write_text(stimulus_text(builder))
    (folder / "bdt_expected.txt").write_text(expected_text(out, answers))
    print("bdt stimulus: %d cycles" % len(builder.lines))
    for name in sorted(stats):
        print("  %-10s %d" % (name, stats[name]))
    for name in ("equal", "positive", "negative", "count0", "count1", "count17", "count32",
                 "epoch0", "epoch1", "last_below", "last_equal", "last_above", "timed",
                 "untimed"):
        if not stats.get(name):
            print("FAIL no case of %s" % name)
    if stats["time_ones"] != 0xFFFF or stats["time_zeros"] != 0xFFFF:
        print("FAIL not every bit of T is both set and clear in a timed record")


if __name__ == "__main__":
    main()
