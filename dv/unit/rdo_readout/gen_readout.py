"""Records, ring contents and expected packets for the readout path unit test."""

import argparse
import os
import random
import zlib

MARKER = 0x5A
FRAME_ROWS = 16384
TOWERS = 2048
TOWERS_PER_ROW = 64
TOWER_ROWS = 32
GROUPS = 128
DENSE_WORDS = 512
DERAND_WORDS = 8192

# Record descriptor fields (low bit, width)
RD_HEADER = (0, 64)
RD_TAG = (64, 64)
RD_FRAME_START = (128, 14)
RD_SENT = (142, 8)
RD_TOWER_SLOT = (150, 8)
RD_COPY_TIME = (158, 9)

# Ready modes of the testbench sink
READY_ALWAYS = 0
READY_RANDOM = 1
READY_AFTER = 2


def ceil_half(value):
    return (value + 1) // 2


def tower_section(towers):
    """Tower words and the sparse flag, as the packet format gives them."""
    nonzero = [index for index in range(TOWERS) if towers[index]]
    if ceil_half(len(nonzero)) < DENSE_WORDS:
        entries = [(index << 16) | towers[index] for index in nonzero]
        words = []
        for first in range(0, len(entries), 2):
            pair = entries[first:first + 2]
            words.append(pair[0] | ((pair[1] << 32) if len(pair) > 1 else 0))
        return words, True
    words = []
    for word in range(DENSE_WORDS):
        value = 0
        for part in range(4):
            value |= towers[4 * word + part] << (16 * part)
        words.append(value)
    return words, False


def tower_cycles(towers, sparse):
    """Cycles of the tower scan: 128 for dense, the group rule for sparse."""
    if not sparse:
        return 128
    cycles = 0
    carry = 0
    for group in range(GROUPS):
        count = sum(1 for tower in towers[16 * group:16 * group + 16] if tower)
        entries = count + carry
        if group < GROUPS - 1:
            words = entries // 2
            carry = entries % 2
        else:
            words = ceil_half(entries)
        cycles += max(1, (words + 3) // 4)
    return cycles


def crc_word(words):
    return zlib.crc32(b"".join(word.to_bytes(8, "little") for word in words))


def pack(fields):
    value = 0
    for (low, width), field in fields:
        assert 0 <= field < (1 << width)
        value |= field << low
    return value


class Case:

    def __init__(self, name, ready_mode, ready_percent, ready_after=0):
        self.name = name
        self.ready_mode = ready_mode
        self.ready_percent = ready_percent
        self.ready_after = ready_after
        self.frame = {}
        self.tower = {}
        self.segments = [[]]
        self.reset_at = None
        self.next_slot = 0
        self.next_frame = 0

    def record(self, rng, arrival, full, sent=0, towers=None, frame_start=None):
        event = rng.randrange(1 << 24)
        bunch = rng.randrange(3564)
        orbit = rng.randrange(1 << 32)
        seq = rng.randrange(1 << 16)
        epoch = rng.randrange(2)
        flags = rng.randrange(4)  # overflow and lost L1A bits are copied as given
        if not full:
            header = (MARKER << 56) | (1 << 54) | ((flags & 1) << 51) | ((flags >> 1) << 50) \
                | (event << 24) | (bunch << 12)
            tag = (orbit << 32) | (seq << 16) | (epoch << 15)
            record = pack([(RD_HEADER, header), (RD_TAG, tag), (RD_COPY_TIME, 1),
                           (RD_FRAME_START, rng.randrange(FRAME_ROWS)),
                           (RD_TOWER_SLOT, rng.randrange(256))])
            words = [header, tag]
            self.segments[-1].append((arrival, record, words + [crc_word(words)]))
            return
        if frame_start is None:
            frame_start = self.next_frame
        self.next_frame = (frame_start + sent + 1) % FRAME_ROWS
        slot = self.next_slot
        self.next_slot = (self.next_slot + 1) % 256
        rows = []
        for row in range(sent + 1):
            value = rng.getrandbits(256)
            address = (frame_start + row) % FRAME_ROWS
            assert address not in self.frame
            self.frame[address] = value
            rows.append(value)
        for row in range(TOWER_ROWS):
            value = 0
            for k in range(TOWERS_PER_ROW):
                value |= towers[TOWERS_PER_ROW * row + k] << (16 * k)
            self.tower[slot * TOWER_ROWS + row] = value
        section, sparse = tower_section(towers)
        nonzero = sum(1 for tower in towers if tower)
        saturated = rng.randrange(2)
        payload = 4 + 4 * sent + len(section)
        header = (MARKER << 56) | (1 << 55) | (saturated << 53) | (int(sparse) << 52) \
            | ((flags >> 1) << 50) | (event << 24) | (bunch << 12) | payload
        tag = (orbit << 32) | (seq << 16) | (epoch << 15) | nonzero
        copy_time = 1 + (1 + sent) + tower_cycles(towers, sparse)
        record = pack([(RD_HEADER, header), (RD_TAG, tag), (RD_FRAME_START, frame_start),
                       (RD_SENT, sent), (RD_TOWER_SLOT, slot), (RD_COPY_TIME, copy_time)])
        words = [header, tag]
        for value in rows:
            words += [(value >> (64 * lane)) & ((1 << 64) - 1) for lane in range(4)]
        words += section
        assert len(words) == 2 + payload
        self.segments[-1].append((arrival, record, words + [crc_word(words)]))

    def reset(self, cycle):
        self.reset_at = cycle
        self.segments.append([])

    def write(self, stream):
        stream.write("C %s %d %d %d %d\n" % (self.name, self.ready_mode, self.ready_percent,
                                            self.ready_after, -1 if self.reset_at is None
                                            else self.reset_at))
        for address, value in sorted(self.frame.items()):
            stream.write("F %x %064x\n" % (address, value))
        for address, value in sorted(self.tower.items()):
            stream.write("T %x %0256x\n" % (address, value))
        for index, segment in enumerate(self.segments):
            stream.write("S %d\n" % index)
            for arrival, record, words in segment:
                stream.write("R %d %042x %d\n" % (arrival, record, len(words)))
                for word in words:
                    stream.write("W %016x\n" % word)
        stream.write("E\n")


# TOWER PATTERNS
def towers_empty():
    return [0] * TOWERS


def towers_random(rng, count):
    towers = [0] * TOWERS
    for index in rng.sample(range(TOWERS), count):
        towers[index] = rng.randrange(1, 1 << 16)
    return towers


def towers_by_group(rng, counts):
    """Given non-zero counts per group of 16, random positions inside each group."""
    towers = [0] * TOWERS
    for group, count in enumerate(counts):
        for index in rng.sample(range(16), count):
            towers[16 * group + index] = rng.randrange(1, 1 << 16)
    return towers


def towers_full(rng):
    return [rng.randrange(1, 1 << 16) for _ in range(TOWERS)]


def carry_patterns(rng):
    """Group counts that stress the carry and the two and three cycle groups."""
    patterns = []
    # Nine per group with the carry alternating: five words, then four
    patterns.append([9] * 113 + [0] * 15)
    # Full groups, each passing a carry on, within the sparse limit
    patterns.append([1] + [16] * 63 + [0] * 64)
    # Group 127 takes a carry and 16 towers: nine words in three cycles
    patterns.append([0] * 126 + [1, 16])
    patterns.append([1] + [0] * 125 + [0, 16])
    # The sparse limit of 1022 towers and one over it, which goes dense
    patterns.append([8] * 127 + [6])
    patterns.append([8] * 127 + [7])
    # Odd counts everywhere
    patterns.append([rng.choice([1, 3, 5, 7, 9, 11]) for _ in range(GROUPS)])
    return [counts for counts in patterns if sum(counts) <= TOWERS]


def random_towers(rng):
    choice = rng.randrange(6)
    if choice == 0:
        return towers_empty()
    if choice == 1:
        return towers_random(rng, rng.randrange(1, 64))
    if choice == 2:
        return towers_random(rng, rng.randrange(64, 1100))
    if choice == 3:
        return towers_full(rng)
    if choice == 4:
        return towers_by_group(rng, [rng.randrange(17) for _ in range(GROUPS)])
    return towers_by_group(rng, rng.choice(carry_patterns(rng)))


def build(rng):
    cases = []

    case = Case("short_back_to_back", READY_ALWAYS, 100)
    for _ in range(12):
        case.record(rng, 0, False)
    cases.append(case)

    case = Case("dense_back_to_back", READY_RANDOM, 60)
    for sent in (0, 1, 53, 128):
        case.record(rng, 0, True, sent, towers_full(rng))
    cases.append(case)

    case = Case("sparse_carry", READY_RANDOM, 80)
    for counts in carry_patterns(rng):
        case.record(rng, 0, True, rng.randrange(4), towers_by_group(rng, counts))
    case.record(rng, 0, True, 2, towers_empty())
    cases.append(case)

    case = Case("frame_ring_wrap", READY_RANDOM, 50)
    case.record(rng, 3, True, 1, towers_random(rng, 100), frame_start=FRAME_ROWS - 1)
    case.record(rng, 3, True, 128, towers_random(rng, 1), frame_start=FRAME_ROWS - 130)
    case.record(rng, 3, True, 0, towers_random(rng, 7), frame_start=FRAME_ROWS - 131)
    cases.append(case)

    case = Case("full_rate_burst", READY_AFTER, 100, ready_after=3000)
    for _ in range(3):
        case.record(rng, 0, True, rng.randrange(20), random_towers(rng))
        case.record(rng, 0, False)
    cases.append(case)

    case = Case("mixed_random", READY_RANDOM, 70)
    arrival = 0
    for _ in range(40):
        arrival += rng.choice([0, 0, 1, 5, 40, 300])
        if rng.random() < 0.4:
            case.record(rng, arrival, False)
        else:
            case.record(rng, arrival, True, rng.choice([0, 1, 7, 53, 128]), random_towers(rng))
    cases.append(case)

    case = Case("slow_sink", READY_RANDOM, 15)
    for _ in range(6):
        case.record(rng, 0, True, rng.randrange(30), random_towers(rng))
        case.record(rng, 0, False)
    cases.append(case)

    # Exactly the whole derandomizer waits for the sink, then leaves at full rate
    case = Case("derandomizer_full", READY_AFTER, 100, ready_after=4000)
    for _ in range(7):
        case.record(rng, 0, True, 128, towers_full(rng))
    for _ in range((DERAND_WORDS - 7 * (2 + 4 + 4 * 128 + DENSE_WORDS)) // 2):
        case.record(rng, 0, False)
    cases.append(case)

    # The largest packets back to back, so the pointers wrap while the buffer stays nearly full
    case = Case("derandomizer_wrap", READY_RANDOM, 90)
    for _ in range(20):
        case.record(rng, 0, True, 128, towers_full(rng))
    cases.append(case)

    case = Case("reset_mid_packet", READY_RANDOM, 50)
    case.record(rng, 0, True, 128, towers_full(rng))
    case.record(rng, 0, True, 10, towers_random(rng, 300))
    case.reset(600)
    case.record(rng, 0, True, 5, towers_random(rng, 40))
    case.record(rng, 0, False)
    case.record(rng, 2, True, 0, towers_full(rng))
    cases.append(case)

    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    cases = build(rng)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "readout_cases.txt"), "w") as stream:
        for case in cases:
            case.write(stream)
    for case in cases:
        records = sum(len(segment) for segment in case.segments)
        words = sum(len(words) for segment in case.segments for _, _, words in segment)
        print("%s: %d records, %d port words" % (case.name, records, words))


if __name__ == "__main__":
    main()
