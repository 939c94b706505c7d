#!/usr/bin/env python3
"""Stimulus and expected outputs for the lane unit test, from the lane rules of doc/interface.rst.

The schedule is driven directly: word j of a slot starting on port cycle T is strobed on
s_sch at T + 2 + j, so the read cycle of the specification is the strobe cycle minus 2.
Outputs appear 4 cycles after the strobe. A row-vote pulse on cycle v judges the word strobed on
v - 5: the lane is lost right after that read, as if it had hunted from there. The word strobed on
v - 4 has already left with its usable bit, so only its word count and CRC error are withdrawn.
Word and CRC counts land one cycle after the word leaves the out stage.

The status word shows what the unit has learned: a lane lost by a vote reads as before until the
cycle after its pulse, and a lane whose header fails until the cycle after its check (strobe + 1).
A lane that read a BC0 header a word early and fails the word 0 check before the pulse that
realigns it counts that loss at the check, in place of the vote's, and reads as lost on the pulse
cycle. The header it realigns on is then checked on the pulse cycle. A lane that loses alignment
alone between its judged word and its pulse counts that loss when it happens, and the pulse adds
none; a realignment that only the pulse keeps reads as lost until the cycle after the pulse.
The usable bit of an aligned lane follows the usable stage, so a change at word 0 shows two
cycles after a change of the aligned bit caused by the same read would.
"""

import argparse
import random
import zlib
from collections import deque
from pathlib import Path

LANES = 16
DEPTH = 32
MARKER = 0xD5
SCH_OFFSET = 2
OUT_OFFSET = 4
ORBIT = 40
START = 200
MASK = (0x7FFF, 0xBFFF)  # lane mask of epoch 0 and epoch 1
P_OF_EPOCH = (6, 7)
HUNT, WAIT, ALIGNED = 0, 1, 2
USABLE_SHOW = 2   # cycles by which the status usable bit trails the aligned bit
TWO_BC0_LANES = (3, 1)
FIRST_BC0_LANES = (5,)
# Lanes whose pulse comes on the bunch-0 word 0 read, with the header that the pulse picks
WORD0_PULSE_LANES = {3: "first", 5: "first", 7: "second"}
WATCH_BEFORE = 12
WATCH_AFTER = 24

# Statistic indices
WORDS, PACKETS, HEADER_ERRORS, CRC_ERRORS, LOSSES, STATUS = 0, 1, 2, 3, 4, 6
STAT_BASE = 0x200


def random_word(rng):
    value = rng.getrandbits(64)
    if value >> 56 == MARKER:
        value ^= 1 << 63
    return value


def header(bunch, tc_count, tower_count, marker=MARKER, bc0=None):
    bc0 = int(bunch == 0) if bc0 is None else bc0
    return marker << 56 | bc0 << 55 | bunch << 36 | tc_count << 8 | tower_count


def header_good(value, bunch, p):
    tc_count = value >> 8 & 0xFF
    tower_count = value & 0xFF
    return (value >> 56 == MARKER and (value >> 55 & 1) == int(bunch == 0)
            and (value >> 36 & 0xFFF) == bunch and tc_count + tower_count + 2 <= 9 * p)


def build_packet(rng, p, bunch, fault=None):
    size = 9 * p
    tower_count = rng.randint(0, 8)
    tc_count = rng.randint(0, size - 2 - tower_count)
    # A TC section that fills the packet, so that the vote can judge any word of it
    if fault in ("bc0_last_tc", "bc0_before_last_tc"):
        tower_count = 0
        tc_count = size - 2
    words = [header(bunch, tc_count, tower_count)]
    if fault == "marker":
        words[0] = header(bunch, tc_count, tower_count, marker=0xD4)
    elif fault == "tag":
        words[0] = header((bunch + 1) % 4096, tc_count, tower_count)
    elif fault == "counts":
        words[0] = header(bunch, size - 1 - tower_count, tower_count)
    elif fault == "bc0":
        words[0] = header(bunch, tc_count, tower_count, bc0=1 - int(bunch == 0))
    words += [random_word(rng) for _ in range(size - 2)]
    if fault == "marker_echo":
        # Word 2 looks like a BC0 header, so a lane of skew 2 hunts it on its header error
        words[0] = header(bunch, tc_count, tower_count, marker=0xD4)
        words[2] = header(0, 0, 0)
    elif fault in ("bc0_tail", "bc0_last_tc"):
        words[size - 2] = header(0, 0, 0)
    elif fault == "bc0_before_last_tc":
        words[size - 3] = header(0, 0, 0)
    crc = zlib.crc32(b"".join(w.to_bytes(8, "little") for w in words))
    words.append(rng.getrandbits(32) << 32 | crc)
    if fault == "crc":
        words[1 + rng.randint(0, size - 3)] ^= 1 << rng.randint(0, 63)
    return words


class Scenario:
    """Slots, lane streams, vote pulses, resets and register reads, all by port cycle."""

    def __init__(self, rng):
        self.rng = rng
        self.sch = {}          # strobe cycle -> (word, first, last, seq, epoch, p, bunch, orbit)
        self.slots = []        # (T, p, bunch, orbit, epoch, seq, words per lane)
        self.lanes = [dict() for _ in range(LANES)]   # arrival cycle -> word
        self.votes = {}        # cycle -> lane bits
        self.resets = set()
        self.reads = {}        # cycle -> address
        self.clears = set()

    def crossing(self, orbit, bunch):
        return START + 9 * (ORBIT * orbit + bunch)

    def schedule(self, orbits, faults):
        seq = 0
        for orbit in orbits:
            epoch = 1 if orbit in (2, 3, 4) else 0
            # Orbits 6 to 9 and 11 have no tail gap, so the next BC0 slot follows the last slot
            # directly
            p = 8 if 6 <= orbit <= 9 or orbit == 11 else P_OF_EPOCH[epoch]
            bunch = 0
            while bunch + p <= ORBIT:
                start = self.crossing(orbit, bunch)
                packets = [build_packet(self.rng, p, bunch, faults.get((orbit, bunch, lane)))
                           for lane in range(LANES)]
                self.slots.append((start, p, bunch, orbit, epoch, seq, packets))
                for j in range(9 * p):
                    self.sch[start + SCH_OFFSET + j] = (
                        j, j == 0, j == 9 * p - 1, seq, epoch, p, bunch, orbit)
                seq += 1
                bunch += p

    def send(self, skews, first, last, lost):
        """Every lane sends on every port cycle of [first, last): the word of its read cycle
        arrival + skew, gap words in between. lost[lane] lists arrival cycles dropped."""
        words = {}
        for start, p, _, _, _, _, packets in self.slots:
            for j in range(9 * p):
                words[start + j] = [packets[lane][j] for lane in range(LANES)]
        for lane in range(LANES):
            for arrival in range(first, last):
                if arrival in lost.get(lane, ()):
                    continue
                read = arrival + skews[lane]
                value = words[read][lane] if read in words else random_word(self.rng)
                self.lanes[lane][arrival] = value


class Model:
    """The lanes at the level of the specification, with the unit's documented timing."""

    def __init__(self, scenario, cycles):
        self.s = scenario
        self.cycles = cycles
        self.expected = {}
        self.increments = []   # (cycle of the update, lane, index)
        self.status = {}       # cycle -> per-lane status bits seen by a read on that cycle
        self.override = {}     # (cycle, lane) -> status bits the unit still shows
        self.late_check = {}   # lane -> cycle on which its realigned header is checked
        self.taken = []        # (lane, judged read, strobe of its own loss or None, kind of loss)
        self.realigned = []    # (lane, read, arrival of the header it aligns on)
        self.reset_lanes()

    def reset_lanes(self):
        self.state = [HUNT] * LANES
        self.fifo = [deque() for _ in range(LANES)]
        self.mask_hold = 0
        self.event = None
        self.usable_hold = [False] * LANES
        self.usable_after = {}  # read cycle -> usable bits after it
        self.vote_losses = set()
        self.alone = {}        # lane -> strobe cycle of its last loss without a vote
        self.alone_kind = {}   # lane -> empty, header or overflow, for the case checks
        self.vote_only = {}    # lane -> pulse cycle up to which its realignment is the vote's

    def flush(self, lane):
        self.fifo[lane].clear()
        self.state[lane] = HUNT

    def count(self, cycle, lane, index, active=True):
        if active:
            self.increments.append((cycle, lane, index))

    def run(self):
        s = self.s
        self.reset_end = -1
        for c in range(-SCH_OFFSET, self.cycles):
            port = c + SCH_OFFSET
            if port in s.resets:
                self.reset_lanes()
                self.reset_end = port
                self.drop_outputs_after(port)
                continue
            self.read(c, s.sch.get(port), s.votes.get(port + 3, 0), s.votes.get(port, 0))
            for lane in range(LANES):
                if c > self.reset_end and c in s.lanes[lane]:
                    self.arrive(c, lane, s.lanes[lane][c])
            self.usable_after[c] = list(self.usable_hold)
            shown = self.usable_after.get(c - USABLE_SHOW, [False] * LANES)
            self.status[port + 1] = [
                (self.state[lane] == ALIGNED) | (shown[lane] and self.state[lane] == ALIGNED) << 1
                for lane in range(LANES)]

    def drop_outputs_after(self, port):
        for cycle in [cycle for cycle in self.expected if cycle > port]:
            del self.expected[cycle]

    def read(self, c, sch, votes, pulses):
        """Read cycle c, strobed on port cycle c + 2. votes are the pulses three cycles later,
        which judge the read two cycles back; pulses are those of this cycle, which count the loss."""
        strobe = c + SCH_OFFSET
        mask = MASK[sch[4]] if sch else self.mask_hold
        if sch:
            self.mask_hold = mask
        values = [None] * LANES
        read_ok = [False] * LANES
        aligned = [False] * LANES
        for lane in range(LANES):
            active = bool(mask >> lane & 1)
            # A lane that lost alignment alone after the judged read still takes the vote
            if votes >> lane & 1 and (self.state[lane] == ALIGNED
                                       or self.alone.get(lane, -1) > c):
                self.lose_after(c - 2, lane, self.state[lane] != ALIGNED)
            if pulses >> lane & 1 and lane in self.vote_losses:
                self.vote_losses.discard(lane)
                self.count(strobe, lane, LOSSES, active)
            fifo = self.fifo[lane]
            if self.state[lane] == ALIGNED:
                aligned[lane] = True
                if fifo and fifo[0][0] <= c - 2:
                    value = fifo.popleft()[1]
                    if sch:
                        values[lane] = value
                        read_ok[lane] = True
                else:
                    self.count(strobe, lane, LOSSES, active)
                    self.alone[lane] = strobe
                    self.alone_kind[lane] = "empty"
                    self.flush(lane)
            elif (self.state[lane] == WAIT and sch and sch[1] and sch[6] == 0
                  and fifo and fifo[0][0] <= c - 2):
                arrival, values[lane] = fifo.popleft()
                self.realigned.append((lane, c, arrival))
                read_ok[lane] = True
                aligned[lane] = True
                self.state[lane] = ALIGNED
        if sch:
            self.word(c, sch, mask, values, read_ok, aligned)

    def lose_after(self, judged, lane, late=False):
        """The lane is lost right after read cycle judged: it hunts the words that arrived from
        then on. The word read one cycle later has left, but its counts are withdrawn. A late lane
        has already lost alignment alone, which counted, so the vote counts nothing."""
        c = judged + 2
        pulse = c + SCH_OFFSET + 3
        before = [] if late else list(self.fifo[lane])
        kept = [(a, self.s.lanes[lane][a]) for a in range(max(judged, self.reset_end + 1), c)
                if a in self.s.lanes[lane]]
        while kept and not (kept[0][1] >> 56 == MARKER and kept[0][1] >> 55 & 1):
            kept.pop(0)
        self.fifo[lane] = deque(kept)
        self.state[lane] = WAIT if kept else HUNT

        # Word 0 of the next read, as the lane reads it before the pulse, when it is not the word
        # that the realigned lane takes there and its check comes before the pulse
        replaced = False
        sch = self.s.sch.get(c + 1 + SCH_OFFSET)
        if (sch and sch[1] and sch[6] == 0 and len(before) >= 2 and before[1][0] <= c - 1
                and not (kept and kept[0] is before[1])):
            active = bool(MASK[sch[4]] >> lane & 1)
            if active and not header_good(before[1][1], 0, sch[5]):
                replaced = True
                self.count(c + 1 + 3, lane, LOSSES)
                self.override[(pulse, lane)] = 0
                self.late_check[lane] = pulse
        alone = None if late or replaced else self.alone_before_pulse(c, lane, before)
        own = self.alone[lane] if late else alone
        self.taken.append((lane, judged, own, self.alone_kind.get(lane) if own else None))
        for cycle in range(c + 3, pulse + 1):
            shown = self.status[c + 2][lane] if alone is None or cycle <= alone else 0
            self.override.setdefault((cycle, lane), shown)
        if late or alone is not None:
            self.vote_only[lane] = pulse
        if alone is not None:
            self.count(alone, lane, LOSSES)
        elif not (replaced or late):
            self.vote_losses.add(lane)
        out = judged + 1 + SCH_OFFSET + OUT_OFFSET
        item = self.expected.get(out)
        if item is not None and item["usable"] >> lane & 1:
            self.increments.remove((out, lane, WORDS))
            if item["crc"] >> lane & 1:
                item["crc"] &= ~(1 << lane)
                self.increments.remove((out, lane, CRC_ERRORS))
        if self.event is not None:
            self.event["usable"][lane] = False

    def alone_before_pulse(self, c, lane, before):
        """Strobe cycle on which the lane, had it stayed aligned, would lose alignment alone before
        its pulse (on strobe c + 5): an empty read, an overflow or a failed word 0 of a slot not
        at bunch 0. None if it would not, or if it would first read a bunch-0 word 0."""
        fifo = deque(before)
        for read in range(c, c + 3):
            sch = self.s.sch.get(read + SCH_OFFSET)
            if sch and sch[1] and sch[6] == 0:
                return None
            if not (fifo and fifo[0][0] <= read - 2):
                self.alone_kind[lane] = "empty"
                return read + SCH_OFFSET
            value = fifo.popleft()[1]
            if sch and sch[1]:
                active = bool(MASK[sch[4]] >> lane & 1)
                if active and not header_good(value, sch[6], sch[5]):
                    self.alone_kind[lane] = "header"
                    return read + SCH_OFFSET + 1
            if read in self.s.lanes[lane]:
                fifo.append((read, self.s.lanes[lane][read]))
                if len(fifo) > DEPTH:
                    self.alone_kind[lane] = "overflow"
                    return read + 3
        return None

    def arrive(self, c, lane, value):
        fifo = self.fifo[lane]
        if self.state[lane] == HUNT:
            if value >> 56 == MARKER and value >> 55 & 1:
                fifo.append((c, value))
                self.state[lane] = WAIT
            return
        fifo.append((c, value))
        if len(fifo) > DEPTH:
            if self.state[lane] == ALIGNED:
                sch = self.s.sch.get(c + 1 + SCH_OFFSET)
                mask = MASK[sch[4]] if sch else self.mask_hold
                self.count(c + 3, lane, LOSSES, bool(mask >> lane & 1))
                self.alone[lane] = c + 3
                self.alone_kind[lane] = "overflow"
            self.flush(lane)

    def word(self, c, sch, mask, values, read_ok, aligned):
        j, first, last, seq, epoch, p, bunch, orbit = sch
        out = c + SCH_OFFSET + OUT_OFFSET
        if first or self.event is None:
            self.event = {"usable": [False] * LANES, "t": [0] * LANES, "w": [0] * LANES,
                          "words": [[] for _ in range(LANES)], "t_max": 0,
                          "aligned": [False] * LANES}
        event = self.event
        if first:
            event["aligned"] = list(aligned)
        usable = [False] * LANES
        header_error = [False] * LANES
        for lane in range(LANES):
            active = bool(mask >> lane & 1)
            value = values[lane]
            if first and read_ok[lane]:
                good = header_good(value, bunch, p)
                event["t"][lane] = value >> 8 & 0xFF
                event["w"][lane] = value & 0xFF
                if active and not good:
                    header_error[lane] = True
                    late = self.late_check.get(lane)
                    # A realignment that only the vote gives loses nothing until the vote is known
                    if late is None and self.vote_only.get(lane, -1) > c + 3:
                        late = self.vote_only[lane]
                    if late is None:
                        # Seen from the cycle after the check, also within a vote's wait
                        self.count(c + 3, lane, LOSSES)
                        self.override.setdefault((c + 3, lane), self.status[c + 2][lane])
                        for cycle in range(c + 4, c + 4 + OUT_OFFSET):
                            self.override.pop((cycle, lane), None)
                    else:
                        self.count(late, lane, LOSSES)
                    self.flush(lane)
                usable[lane] = active and good
            elif not first:
                usable[lane] = event["usable"][lane] and read_ok[lane]
            if usable[lane]:
                event["words"][lane].append(value)
        event["usable"] = usable
        self.usable_hold = list(usable)
        if first:
            self.late_check.clear()
            event["t_max"] = max([event["t"][k] for k in range(LANES) if usable[k]] + [0])

        tc = [usable[k] and 1 <= j <= event["t"][k] for k in range(LANES)]
        tower = [usable[k] and event["t"][k] < j <= event["t"][k] + event["w"][k]
                 for k in range(LANES)]
        crc_error = [False] * LANES
        align_error = [False] * LANES
        if last:
            for lane in range(LANES):
                if usable[lane]:
                    words = event["words"][lane]
                    crc = zlib.crc32(b"".join(w.to_bytes(8, "little") for w in words[:-1]))
                    crc_error[lane] = words[-1] & 0xFFFFFFFF != crc
                # A lane hunting at word 0 is no error lane, but an empty read at word 0 is one
                align_error[lane] = (bool(mask >> lane & 1) and event["aligned"][lane]
                                     and not usable[lane])

        for lane in range(LANES):
            active = bool(mask >> lane & 1)
            if active and (usable[lane] or header_error[lane]):
                self.count(out, lane, WORDS)
            if first and usable[lane]:
                self.count(out - 1, lane, PACKETS)
            if header_error[lane]:
                self.count(out - 1, lane, HEADER_ERRORS)
            if crc_error[lane]:
                self.count(out, lane, CRC_ERRORS)

        def bits(flags):
            return sum(1 << k for k in range(LANES) if flags[k])

        self.expected[out] = {
            "sch": sch, "usable": bits(usable), "tc": bits(tc), "tower": bits(tower),
            "t_max": event["t_max"], "header": bits(header_error), "crc": bits(crc_error),
            "align": bits(align_error), "data": [values[k] or 0 for k in range(LANES)]}

    def register(self, cycle, address, clears):
        """Value of a LANE_STAT read on port cycle cycle, answered on the next cycle."""
        lane = (address - STAT_BASE) >> 3
        index = address & 7
        if index == 6:
            return True, self.override.get((cycle, lane), self.status[cycle][lane])
        if index in (5, 7):
            return False, 0
        floor = max([q for q in clears if q < cycle] + [-1])
        value = sum(1 for (when, number, kind) in self.increments
                    if number == lane and kind == index and floor < when < cycle)
        return True, value


def build(seed, second_bc0=False, two_bc0_pulse=False, word0_pulse=False, watch=None):
    rng = random.Random(seed)
    s = Scenario(rng)

    # Faults of orbit 1 (epoch 0, P = 6, slots at bunches 0, 6, 12, 18, 24, 30)
    faults = {
        (1, 6, 1): "crc",
        (1, 12, 2): "marker",
        (1, 12, 3): "tag",
        (1, 12, 4): "counts",
        (1, 12, 5): "bc0",
        (1, 12, 12): "marker_echo",
        (1, 12, 15): "marker",   # inactive in epoch 0: ignored
        (4, 7, 14): "crc",       # inactive in epoch 1
        (4, 14, 14): "marker",
    }
    # BC0 headers that a vote-lost lane holds and then fails on their TC count
    for lane in (12, 14):
        faults[(7, 0, lane)] = "counts"
    for lane in (1, 7, 8, 10, 11):
        faults[(8, 0, lane)] = "counts"
    faults[(11, 32, 11)] = "marker"
    # Word 9P - 2 of the last slot of orbit 9 looks like a BC0 header on lane 5
    if second_bc0:
        faults[(9, 32, 5)] = "bc0_tail"
    # and on lanes 1, 3 and 5
    if two_bc0_pulse:
        for lane in TWO_BC0_LANES + FIRST_BC0_LANES:
            faults[(9, 32, lane)] = "bc0_tail"
    # Lanes 3 and 5 carry a look-alike on word 9P - 2 and 9P - 3, lane 7 on word 9P - 3, each
    # at the end of a TC section that fills the packet
    if word0_pulse:
        faults[(9, 32, 3)] = "bc0_last_tc"
        faults[(9, 32, 5)] = "bc0_before_last_tc"
        faults[(9, 32, 7)] = "bc0_before_last_tc"
    # BC0 headers of orbit 12 that lanes 1 and 3 hold only because a vote may still come
    for lane in (1, 3):
        faults[(12, 0, lane)] = "counts"
    s.schedule(range(0, 13), faults)

    # Skews: the window edges on alternate lanes, swapped after the reset
    skews1 = [2 if lane % 2 == 0 else 28 for lane in range(LANES)]
    skews1[8] = 28
    skews1[13] = 3
    skews1[10] = 15
    skews2 = [30 - skew for skew in skews1]
    skews2[4] = 9
    skews2[7] = 3
    skews2[9] = 5
    skews2[11] = 3
    skews2[4] = 5
    skews2[8] = 4
    skews2[10] = 4
    skews2[12] = 3
    skews2[14] = 3
    reset_at = s.crossing(3, 14) + 20
    switch = reset_at + 2

    lost = {}
    slot3 = s.crossing(1, 18)
    lost[6] = list(range(slot3 + 20 - 2, slot3 + 20 - 2 + 6))          # outage: empty read
    lost[8] = [slot3 + 15 - 28]                                          # slip at skew 28
    lost[13] = [slot3 + 12 - 3]                                          # slip at skew 3
    lost[0] = [slot3 + 25 - 2]                                           # slip at skew 2
    s.send(skews1, 0, switch, lost)
    # Lane 1 has skew 2 after the reset, so losing word 0 of a slot makes its read empty
    # Lanes 7, 9, 11 and 13 lose the CRC word of the last slot of orbit 6, so each reads the BC0
    # header of orbit 7 one cycle early. Lane 13 gets no vote and fails its header at orbit 7.
    slip_crc = s.crossing(6, 32) + 71
    lost2 = {1: [s.crossing(5, 6) - 2]}
    for lane in (7, 9, 11, 13):
        lost2[lane] = [slip_crc - skews2[lane]]

    # A lane that loses the last words before a BC0 slot reads its header that many words early
    def slip(lane, orbit, words):
        start = s.crossing(orbit, 0)
        lost2.setdefault(lane, []).extend(
            start - word - skews2[lane] for word in range(1, words + 1))

    slip(4, 7, 3)
    slip(10, 7, 2)
    slip(8, 7, 2)
    for lane, words in ((7, 1), (8, 2), (11, 1), (10, 2), (9, 1)):
        slip(lane, 8, words)
    # Lane 9 at orbit 8 and lane 12 at orbit 10 hear no vote, so word 0 fails its check
    slip(14, 9, 1)
    slip(12, 10, 1)
    # Lanes that lose the last words of orbit 11 read an empty FIFO while the BC0 header of orbit
    # 12 arrives: lanes 1, 3 and 5 at skew 2 on the CRC word, lane 7 (skew 3) one word earlier,
    # lane 9 (skew 5) three and lane 13 (skew 27) twenty-five words earlier
    for lane, words in ((1, 1), (3, 1), (5, 1), (7, 2), (9, 4), (13, 26)):
        slip(lane, 12, words)
    # Lane 5 (skew 2) loses word 9P - 3 of the last slot of orbit 9 and reads an empty FIFO
    # three cycles before the BC0 word 0 read of orbit 10, just after a word that looks like a BC0
    # header arrived. No pulse comes, so it aligns on the header of orbit 10, which arrives after
    # the loss.
    if second_bc0:
        lost2.setdefault(5, []).append(s.crossing(10, 0) - 3 - skews2[5])
    # Lanes 1, 3 and 5 (skew 2) lose the CRC word of the last slot of orbit 9 and read an empty FIFO
    # on the cycle before the BC0 word 0 read of orbit 10. The look-alike and the BC0 header of
    # orbit 10 arrived three and one cycles before that read.
    if two_bc0_pulse:
        for lane in TWO_BC0_LANES + FIRST_BC0_LANES:
            lost2.setdefault(lane, []).append(s.crossing(10, 0) - 1 - skews2[lane])
    # Lanes 3 and 5 (skew 2) lose the CRC word of the last slot of orbit 9, and lane 7 (skew 3)
    # its last two words, so each reads an empty FIFO just before the BC0 word 0 read of orbit 10
    # with the look-alike and the BC0 header of orbit 10 among its last four arrivals
    if word0_pulse:
        for lane in (3, 5):
            lost2.setdefault(lane, []).append(s.crossing(10, 0) - 1 - skews2[lane])
        lost2.setdefault(7, []).extend(s.crossing(10, 0) - word - skews2[7] for word in (1, 2))
    # Lane 10 (skew 4) reads the BC0 header of orbit 10 one word early and fails word 0
    slip(10, 10, 1)
    s.send(skews2, switch, s.crossing(13, 0), lost2)

    # Vote pulses judge the word strobed five cycles before them
    def vote(orbit, bunch, word, lane):
        port = s.crossing(orbit, bunch) + SCH_OFFSET + word + 5
        s.votes[port] = s.votes.get(port, 0) | 1 << lane

    vote(1, 24, 12, 9)          # mid-event
    # Orbit 6 (P = 8): lane 0 (skew 28) is lost on word 42 of the last slot, while the BC0
    # header of orbit 7 arrives; it keeps the header and aligns at orbit 7
    vote(6, 32, 42, 0)
    vote(6, 32, 70, 1)          # skew 2, last TC word: realigns at the BC0 word 0 read meanwhile
    vote(6, 24, 69, 2)          # skew 28, word 9P - 3: hunting at word 0 of the next slot
    vote(6, 8, 68, 3)           # skew 2, word 9P - 4
    vote(6, 0, 70, 5)           # skew 2, word 9P - 2, next slot not at bunch 0
    vote(6, 16, 70, 6)          # skew 28, word 9P - 2
    # The slipped lanes hear their vote on or after the bunch-0 word 0 read of orbit 7. A hunt
    # from the judged read would have held the header there, so they align at orbit 7.
    vote(6, 32, 68, 7)          # skew 3, word 9P - 4
    vote(6, 32, 67, 9)          # skew 5, word 9P - 5
    vote(6, 32, 69, 11)         # skew 3, word 9P - 3
    # Lanes two and three words ahead hear their vote after the BC0 word 0 read of orbit 7
    vote(6, 32, 67, 4)          # three ahead, skew 5, pulse on the word 0 read
    vote(6, 32, 67, 10)         # two ahead, skew 4, pulse on the word 0 read
    vote(6, 32, 68, 8)          # two ahead, skew 4, pulse one cycle after it
    # The held BC0 header fails its check, so each lane counts two losses
    vote(6, 32, 68, 14)         # in step, the check on the pulse cycle
    vote(6, 32, 69, 12)         # in step, the check before the pulse
    vote(7, 32, 68, 7)          # one ahead, the late check on the pulse cycle
    vote(7, 32, 68, 8)          # two ahead, the late check on the pulse cycle
    vote(7, 32, 69, 11)         # one ahead, word 0 failed before the pulse
    vote(7, 32, 70, 1)          # in step, skew 2, the check two cycles before the pulse
    vote(7, 32, 67, 10)         # two ahead, pulse on the word 0 read
    vote(8, 32, 69, 14)         # one ahead, word 0 failed before the pulse
    # Empty reads between the judged word and the pulse of orbit 11. The lane hunts from the
    # judged read, so it keeps the BC0 header that arrived just before its empty read. Lane 1
    # hears no pulse and drops that header, whose check fails.
    vote(11, 32, 69, 3)         # as lane 1, but the pulse comes after that header has failed
    vote(11, 32, 67, 5)         # empty read 4 after, pulse on the BC0 word 0 read
    vote(11, 32, 68, 7)         # empty read 2 after, BC0 word 0 read 1 before the pulse
    vote(11, 32, 64, 9)         # empty read 4 after, pulse 3 cycles before the BC0 word 0 read
    vote(11, 32, 45, 13)        # empty read 1 after, pulse long before the BC0 word 0 read
    # Lane 11 fails word 0 of the next slot between its judged word and the pulse
    vote(11, 24, 70, 11)
    # The pulse for lane 10 comes on the cycle its deferred word 0 error takes effect. Its header
    # arrived before the judged word, so the pulse does not realign it.
    vote(9, 32, 69, 10)
    # The pulses for lanes 3 and 1 judge the reads of words 9P - 3 and 9P - 2, between the two
    # arrivals, and come two and three cycles after the BC0 word 0 read. A hunt from either judged
    # read finds the header of orbit 10 first, so the lane aligns on it at that word 0.
    # Lane 5 is lost the same way, but its pulse judges the read of word 9P - 4, on the cycle the
    # look-alike arrives, and comes one cycle after the BC0 word 0 read. The hunt from the judged
    # read takes the look-alike at that word 0.
    if two_bc0_pulse:
        vote(9, 32, 69, 3)
        vote(9, 32, 70, 1)
        vote(9, 32, 68, 5)
    # The pulses for lanes 3, 5 and 7 judge the read of word 9P - 5 and come on the BC0 word 0
    # read itself. The look-alike of lanes 3 and 5 arrived after or on the judged read, so the hunt
    # takes it there. That of lane 7 arrived the cycle before, so lane 7 takes the header of
    # orbit 10.
    if word0_pulse:
        for lane in WORD0_PULSE_LANES:
            vote(9, 32, 67, lane)

    s.resets.update(range(0, 4))
    s.resets.update(range(reset_at, reset_at + 4))

    # Register reads: a sweep in orbit 2, a clear, a few lanes, and a final sweep
    addresses = [STAT_BASE + 8 * lane + index for lane in range(LANES) for index in range(8)]
    sweep1 = s.crossing(2, 21)
    for offset, address in enumerate(addresses):
        s.reads[sweep1 + offset] = address
    clear_at = sweep1 + len(addresses) + 3
    s.clears.add(clear_at)
    for offset, address in enumerate(addresses[:32]):
        s.reads[clear_at + 5 + offset] = address
    final = s.crossing(5, 14)
    for offset, address in enumerate(addresses):
        s.reads[final + offset] = address
    for orbit in (7, 8, 9, 10, 12):
        last = s.crossing(orbit, 20)
        for offset, address in enumerate(addresses):
            s.reads[last + offset] = address

    # Every cycle around a BC0 slot where a count or status moves
    for orbit, lane, index in ((7, 11, LOSSES), (8, 9, LOSSES), (9, 14, STATUS),
                               (10, 12, STATUS)):
        start = s.crossing(orbit, 0)
        for cycle in range(start - 2, start + 12):
            s.reads[cycle] = STAT_BASE + 8 * lane + index
    # Every cycle where a loss between the judged word and the pulse counts or shows
    last_slot = s.crossing(11, 32)
    for first, last, lane, index in ((0, 9, 11, LOSSES), (10, 16, 11, STATUS),
                                     (44, 54, 13, LOSSES), (62, 72, 9, LOSSES),
                                     (72, 81, 3, LOSSES), (81, 90, 3, STATUS)):
        for cycle in range(last_slot + first, last_slot + last):
            s.reads[cycle] = STAT_BASE + 8 * lane + index
    # One statistic of one lane on every cycle around a BC0 slot and the pulses near it
    if watch is not None:
        lane, index, orbit = watch
        start = s.crossing(orbit, 0)
        for cycle in range(start - WATCH_BEFORE, start + WATCH_AFTER):
            s.reads[cycle] = STAT_BASE + 8 * lane + index
    cycles = s.crossing(13, 0) + 40
    return s, cycles


def lone_loss_pulse(model, s, lane):
    """The one pulse that the lane takes after a loss alone in the last slot of orbit 9, as its
    judged read, the kind and read of its own loss, its pulse read and the BC0 headers among the
    last four arrivals before that loss. Cycles are read cycles (strobe minus 2)."""
    taken = [item for item in model.taken if item[0] == lane and item[2] is not None
             and s.crossing(9, 32) <= item[1] < s.crossing(10, 0)]
    if len(taken) != 1:
        raise SystemExit(f"FAIL gen_lnk: lane {lane} takes {len(taken)} pulses after a loss alone "
                         "in the last slot of orbit 9")
    _, judged, strobe, kind = taken[0]
    loss = strobe - SCH_OFFSET
    headers = [a for a in range(loss - 4, loss)
               if a in s.lanes[lane] and s.lanes[lane][a] >> 56 == MARKER
               and s.lanes[lane][a] >> 55 & 1]
    return judged, kind, loss, judged + 5, headers


def check_two_bc0_pulse(model, s, lane, first=False):
    """Confirms from the model run that the lane reaches the case of two BC0 headers in its last
    four words before it loses alignment alone, a bunch-0 word 0 read before the pulse, and a
    judged read between the two headers, and that the model aligns on the second at that read.
    With first set, the judged read is on or before the first arrival and the model must align on
    the first header. Cycles are read cycles (strobe minus 2)."""
    judged, kind, loss, pulse, headers = lone_loss_pulse(model, s, lane)
    word0 = [c for c in range(loss + 1, pulse)
             if (s.sch.get(c + SCH_OFFSET) or (0, False))[1] and s.sch[c + SCH_OFFSET][6] == 0]
    aligned = [item for item in model.realigned if item[0] == lane and item[1] in word0]
    print(f"lane {lane}: judged read {judged}, own {kind} read {loss}, BC0 headers arrived on "
          f"{headers} of {loss - 4}..{loss - 1}, bunch-0 word 0 read {word0}, pulse read {pulse}, "
          f"aligned {aligned}")
    between = headers[0] < judged <= headers[1] if len(headers) == 2 else False
    wanted = headers[0] if first else headers[-1]
    if not (kind == "empty" and judged < loss and len(headers) == 2 and between != first
            and len(word0) == 1 and aligned == [(lane, word0[0], wanted)]):
        raise SystemExit(f"FAIL gen_lnk: lane {lane} misses the two-header case")


def check_word0_pulse(model, s, lane, pick):
    """Confirms from the model run that the lane loses alignment alone on an empty read with two BC0
    headers among its last four arrivals, that its pulse comes on the bunch-0 word 0 read itself
    and judges a TC word of an event in which the lane is active and usable, and that the model
    aligns it there on the header named by pick (first or second). Cycles are read cycles."""
    word0 = s.crossing(10, 0)
    judged, kind, loss, pulse, headers = lone_loss_pulse(model, s, lane)
    aligned = [item for item in model.realigned if item[0] == lane and item[1] == word0]
    item = model.expected.get(judged + SCH_OFFSET + OUT_OFFSET)
    sch = s.sch[judged + SCH_OFFSET]
    voting = (bool(MASK[sch[4]] >> lane & 1) and item is not None
              and bool(item["usable"] >> lane & 1) and bool(item["tc"] >> lane & 1))
    print(f"lane {lane}: judged read {judged} (word {sch[0]}, TC word of a usable lane {voting}), "
          f"own {kind} read {loss}, BC0 headers arrived on {headers} of {loss - 4}..{loss - 1}, "
          f"bunch-0 word 0 read {word0}, pulse read {pulse}, aligned {aligned}")
    if len(headers) != 2:
        raise SystemExit(f"FAIL gen_lnk: lane {lane} holds {len(headers)} BC0 headers")
    if pick == "first":
        kept = judged <= headers[0]
        wanted = headers[0]
    else:
        kept = headers[0] < judged <= headers[1]
        wanted = headers[1]
    if not (kind == "empty" and judged < loss < word0 and pulse == word0 and voting and kept
            and aligned == [(lane, word0, wanted)]):
        raise SystemExit(f"FAIL gen_lnk: lane {lane} misses the pulse on the BC0 word 0 read")


def watch_argument(text):
    fields = [int(field) for field in text.split(":")]
    lane, index, orbit = fields + [10] * (3 - len(fields))
    if not (len(fields) in (2, 3) and 0 <= lane < LANES and 1 <= orbit <= 12
            and index in (WORDS, PACKETS, HEADER_ERRORS, CRC_ERRORS, LOSSES, STATUS)):
        raise argparse.ArgumentTypeError(f"no statistic {text}")
    return lane, index, orbit


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--second-bc0", action="store_true",
                        help="add the lane lost alone with a second BC0 header close behind")
    parser.add_argument("--two-bc0-pulse", action="store_true",
                        help="add the lanes lost alone with two BC0 headers held and a pulse")
    parser.add_argument("--word0-pulse", action="store_true",
                        help="add the lanes lost alone with two BC0 headers held and a pulse on "
                        "the BC0 word 0 read")
    parser.add_argument("--watch", type=watch_argument, metavar="LANE:INDEX[:ORBIT]",
                        help="read this LANE_STAT word on every cycle around the BC0 slot of "
                        "the orbit (10 unless given)")
    args = parser.parse_args()

    s, cycles = build(args.seed, args.second_bc0, args.two_bc0_pulse, args.word0_pulse,
                      args.watch)
    model = Model(s, cycles)
    model.run()
    if args.word0_pulse:
        for lane, pick in WORD0_PULSE_LANES.items():
            check_word0_pulse(model, s, lane, pick)
    if args.two_bc0_pulse:
        for lane in TWO_BC0_LANES:
            check_two_bc0_pulse(model, s, lane)
        for lane in FIRST_BC0_LANES:
            check_two_bc0_pulse(model, s, lane, first=True)

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "lnk_stimulus.hex", "w") as stim, open(out / "lnk_expected.hex", "w") as exp:
        stim.write(f"{cycles:x} {MASK[0]:04x} {MASK[1]:04x}\n")
        for cycle in range(cycles):
            rst = int(cycle in s.resets)
            valid = 0
            data = []
            for lane in range(LANES):
                word = s.lanes[lane].get(cycle)
                valid |= (word is not None) << lane
                data.append(word or 0)
            sch = s.sch.get(cycle)
            if rst or sch is None:
                sch_fields = [0] * 9
            else:
                sch_fields = [1, sch[0], int(sch[1]), int(sch[2]), sch[3], sch[4], sch[5], sch[6],
                              sch[7]]
            read = s.reads.get(cycle)
            # Between reads the address rests on lane 0's word count, so read data must stay
            # zero while the count changes under an idle port
            held_address = read if read is not None else STAT_BASE
            stim.write(" ".join(f"{v:x}" for v in [rst, valid, s.votes.get(cycle, 0)] + sch_fields
                                + [int(read is not None), held_address, int(cycle in s.clears)]
                                + data) + "\n")

            item = model.expected.get(cycle)
            response = None
            if cycle - 1 in s.reads and cycle - 1 not in s.resets:
                response = model.register(cycle - 1, s.reads[cycle - 1], s.clears | s.resets)
            hit, rdata = response if response else (False, 0)
            if item:
                j, first, last, seq, epoch, p, bunch, orbit = item["sch"]
                fields = [1, j, int(first), int(last), seq, epoch, p, bunch, orbit, item["usable"],
                          item["tc"], item["tower"], item["t_max"], item["header"], item["crc"],
                          item["align"]]
                data = item["data"]
            else:
                fields = [0] * 16
                data = [0] * LANES
            exp.write(" ".join(f"{v:x}" for v in fields + [int(hit), rdata] + data) + "\n")
    print(f"lnk stimulus: {cycles} cycles, {len(s.slots)} slots, {len(model.increments)} counts")


if __name__ == "__main__":
    main()
