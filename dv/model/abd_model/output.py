from dataclasses import dataclass

from . import props, split

OUT_MARKER = 0xC5
SLOTS_MAX = 128
MASK32 = (1 << 32) - 1


# SELECTION
@dataclass
class Selection:
    n: int                  # effective slot count
    sent: list              # cluster IDs of slots 0 to sent - 1
    eligible: int
    not_sent: int           # energy of clusters not placed in a slot
    truncated: bool


def slot_count(cfg):
    return min(cfg.out_count, SLOTS_MAX, 9 * cfg.p - 1)


def select(sums, cfg):
    n = slot_count(cfg)
    eligible = [index for index, total in enumerate(sums) if total.E >= cfg.out_threshold]
    ranked = sorted(eligible, key=lambda index: (-sums[index].E, index))
    sent = ranked[:n]
    chosen = set(sent)
    not_sent = sum(total.E for index, total in enumerate(sums) if index not in chosen)
    return Selection(n, sent, len(eligible), not_sent, len(eligible) > n)


# TREES
# Feature numbers follow the order of the list in the spec; comparisons are unsigned
def features(record_fields, sums):
    return [
        record_fields["mean_row"], record_fields["mean_phi"], record_fields["mean_layer"],
        record_fields["frac0"], record_fields["frac1"], record_fields["frac2"],
        record_fields["width_row"], record_fields["width_phi"], record_fields["width_layer"],
        min(sums.E, 0xFFFF), sums.count, layer_span(sums),
    ]


def layer_span(sums):
    return sums.last - sums.first if sums.last >= sums.first else 0


def tree_score(values, cfg):
    score = 0
    for tree in range(cfg.tree_count):
        node = 0
        while node < 15:
            feature = cfg.tree_feature[tree][node]
            right = values[feature] > cfg.tree_threshold[tree][node]
            node = 2 * node + (2 if right else 1)
        score += cfg.tree_leaf[tree][node - 15]
    return max(-0x8000, min(0x7FFF, score))


# FRAME WORDS
def lanes_to_word(lanes):
    value = 0
    for index, lane in enumerate(lanes):
        value |= (lane & ((1 << 64) - 1)) << (64 * index)
    return value


def word_to_lanes(value):
    return [(value >> (64 * index)) & ((1 << 64) - 1) for index in range(4)]


def cluster_record(cluster_id, sums, cfg):
    fields = props.properties(sums)
    score = tree_score(features(fields, sums), cfg) & 0xFFFF
    time_valid = int(bool(cfg.time_mode) and sums.Et > 0)
    time = props.cluster_time(sums.Et, sums.Ett) if time_valid else 0
    shared = min(sums.shared, split.SHARED_MAX) if cfg.split_mode else 0
    lane0 = (1 << 63) | (cluster_id << 56) | (time_valid << 55) | (shared << 48) \
        | (sums.count << 32) | sums.E
    lane1 = (fields["mean_row"] << 48) | (fields["mean_phi"] << 32) \
        | (fields["mean_layer"] << 16) | score
    lane2 = (fields["frac0"] << 48) | (fields["frac1"] << 32) | (fields["frac2"] << 16) \
        | (sums.first << 6) | sums.last
    lane3 = (fields["width_row"] << 48) | (fields["width_phi"] << 32) \
        | (fields["width_layer"] << 16) | time
    return lanes_to_word([lane0, lane1, lane2, lane3])


@dataclass
class FrameHeader:
    epoch: int
    p: int
    bunch: int
    seq: int
    n: int
    flags: int
    orbit: int
    clusters: int
    eligible: int
    sent: int
    total: int
    unclustered: int
    not_sent: int
    usable: int
    error_lanes: int
    time_mode: int = 0
    split_mode: int = 0


def header_word(h):
    lane0 = (OUT_MARKER << 56) | (h.epoch << 55) | (h.p << 50) | (h.split_mode << 49) \
        | (h.time_mode << 48) | ((h.bunch & 0xFFF) << 36) | ((h.seq & 0xFFFF) << 20) \
        | (h.n << 12) | h.flags
    lane1 = ((h.orbit & MASK32) << 32) | (h.clusters << 24) | (h.eligible << 16) | (h.sent << 8)
    lane2 = ((h.total & MASK32) << 32) | (h.unclustered & MASK32)
    lane3 = ((h.not_sent & MASK32) << 32) | (h.usable << 16) | h.error_lanes
    return lanes_to_word([lane0, lane1, lane2, lane3])


def parse_header(value):
    lane0, lane1, lane2, lane3 = word_to_lanes(value)
    return FrameHeader(
        epoch=(lane0 >> 55) & 1, p=(lane0 >> 50) & 0x1F, bunch=(lane0 >> 36) & 0xFFF,
        seq=(lane0 >> 20) & 0xFFFF, n=(lane0 >> 12) & 0xFF, flags=lane0 & 0x3FF,
        orbit=lane1 >> 32, clusters=(lane1 >> 24) & 0xFF, eligible=(lane1 >> 16) & 0xFF,
        sent=(lane1 >> 8) & 0xFF, total=lane2 >> 32, unclustered=lane2 & MASK32,
        not_sent=lane3 >> 32, usable=(lane3 >> 16) & 0xFFFF, error_lanes=lane3 & 0xFFFF,
        time_mode=(lane0 >> 48) & 1, split_mode=(lane0 >> 49) & 1)


def parse_record(value):
    lane0, lane1, lane2, lane3 = word_to_lanes(value)
    return {
        "valid": lane0 >> 63, "id": (lane0 >> 56) & 0x7F, "time_valid": (lane0 >> 55) & 1,
        "shared": (lane0 >> 48) & 0x7F, "count": (lane0 >> 32) & 0xFFFF,
        "E": lane0 & MASK32, "mean_row": lane1 >> 48, "mean_phi": (lane1 >> 32) & 0xFFFF,
        "mean_layer": (lane1 >> 16) & 0xFFFF, "score": lane1 & 0xFFFF,
        "frac0": lane2 >> 48, "frac1": (lane2 >> 32) & 0xFFFF, "frac2": (lane2 >> 16) & 0xFFFF,
        "first": (lane2 >> 6) & 0x3F, "last": lane2 & 0x3F,
        "width_row": lane3 >> 48, "width_phi": (lane3 >> 32) & 0xFFFF,
        "width_layer": (lane3 >> 16) & 0xFFFF, "time": lane3 & 0xFFFF,
    }


def frame_words(header, selection, sums, cfg):
    """Words of frame cycles 0 to N: the header and N slots (an empty slot is zero)."""
    words = [header_word(header)]
    for slot in range(selection.n):
        if slot < len(selection.sent):
            cluster_id = selection.sent[slot]
            words.append(cluster_record(cluster_id, sums[cluster_id], cfg))
        else:
            words.append(0)
    return words
