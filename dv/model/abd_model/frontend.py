import zlib
from dataclasses import dataclass, field

from .cluster import Cell, TcCycle
from .config import Config, LANES, LAYERS

HEADER_MARKER = 0xD5
DISAGREE_LIMIT = 4
TOWERS = 2048
TOWER_PARTIALS_MAX = 4

FLAG_CRC = 1 << 0
FLAG_HEADER = 1 << 1
FLAG_ALIGN = 1 << 2
FLAG_DROP = 1 << 3
FLAG_SEED_CAP = 1 << 4
FLAG_WINDOW_CAP = 1 << 5
FLAG_Q_CAP = 1 << 6
FLAG_OUT_TRUNC = 1 << 7
FLAG_TOWER = 1 << 8
FLAG_LATE = 1 << 9
FLAGS_LANE_FAULTS = FLAG_CRC | FLAG_HEADER | FLAG_ALIGN | FLAG_DROP

TIME_GROUPS = 4
TIME_LANE_BASE = 12
TOA_WIDTH = 10
TOA_MASK = (1 << TOA_WIDTH) - 1
EVEN_BITS = 0x5555555555555555
ODD_BITS = 0xAAAAAAAAAAAAAAAA


# PER-CELL ARITHMETIC
def calibrate(cell, cfg):
    e1 = (cell.e * cfg.gain[cell.layer]) >> 8
    cell.E = (e1 * cfg.type_weight[cell.type]) >> 6
    cell.H = (cell.E * cfg.prescale[cell.row]) >> 8
    cell.region = cfg.region[cell.layer]
    return cell


def record_row(record):
    return (record >> 20) & 0x3F


def make_cell(record, slot):
    return Cell(slot=slot, row=(record >> 20) & 0x3F, phi=(record >> 12) & 0xFF,
                layer=(record >> 26) & 0x3F, type=(record >> 10) & 0x3, e=record & 0x3FF)


def is_cell(record, cfg):
    """An accepted record is a cell when it passes these checks; a failing nonzero one drops."""
    return ((record >> 26) & 0x3F) < LAYERS and record_row(record) < cfg.rows \
        and ((record >> 12) & 0xFF) < cfg.phi_bins


# TIME WORDS
def parity(value):
    return bin(value).count("1") & 1


def time_fold(words):
    """Bits 63:62 of a time word: parity of the odd and of the even bits of the three words."""
    value = 0
    for item in words:
        value ^= item
    return (parity(value & ODD_BITS) << 1) | parity(value & EVEN_BITS)


def time_group(lane):
    return lane // 3


def toa_field(lane, slot):
    return 2 * (lane % 3) + slot


def record_lanes(group):
    return range(3 * group, 3 * group + 3)


# ROW VOTE
@dataclass
class VoteStep:
    pair: int
    open_after: int
    accepted: dict          # lane -> (bool, bool)
    disagree: set


def vote(open_row, records):
    """One TC cycle. records: {voting lane: (slot 0 record, slot 1 record)}."""
    n = len(records)
    low = sum(1 for pair in records.values() if any(record_row(r) == open_row for r in pair))
    high = sum(1 for pair in records.values() if any(record_row(r) == open_row + 2 for r in pair))
    pair_row = open_row + 1 if high > low else open_row

    accepted = {}
    disagree = set()
    for lane, pair in records.items():
        flags = tuple(pair_row <= record_row(r) <= pair_row + 1 for r in pair)
        accepted[lane] = flags
        if not all(flags):
            disagree.add(lane)

    passing = 0
    for row in (open_row + 1, open_row + 2):
        count = sum(1 for pair in records.values() if record_row(pair[1]) >= row)
        if 2 * count > n:
            passing += 1
    return VoteStep(pair_row, open_row + passing, accepted, disagree)


# EVENT FRONT END
@dataclass
class LaneState:
    usable: bool = False
    tc_count: int = 0
    tower_count: int = 0
    header_error: bool = False
    crc_error: bool = False
    lost_at: int = None     # word index at which the lane stopped being usable mid-event
    dropped: int = 0
    disagreements: int = 0
    time_check: int = 0     # a pairing check of this time lane failed in the event
    words: list = field(default_factory=list)


@dataclass
class FrontendResult:
    tc_cycles: list
    t_max: int
    cells: list
    total: int
    usable0: int
    error_lanes: int
    flags: int
    towers: list
    tower_overflow: bool
    lanes: list


class EventFrontend:
    """The lane checks, row vote and cell arithmetic of one event, fed one packet word at a time."""

    def __init__(self, cfg, p, bunch, lane_mask=None):
        self.cfg = cfg
        self.p = p
        self.bunch = bunch
        self.lane_mask = cfg.lane_mask if lane_mask is None else lane_mask
        self.lanes = [LaneState() for _ in range(LANES)]
        self.open_row = 0
        self.t_max = 0
        self.tc_cycles = []
        self.towers = [0] * TOWERS
        self.partials = [0] * TOWERS
        self.tower_overflow = False
        self.flags = 0
        self.usable0 = 0
        self.time_mode = bool(cfg.time_mode)
        self.failed = [None] * TIME_GROUPS      # word of each group's first failed check

    def record_lane(self, lane):
        return not self.time_mode or lane < TIME_LANE_BASE

    def active(self, lane):
        return bool(self.lane_mask >> lane & 1)

    def step(self, j, reads):
        """Word j. reads: {lane: word or None} for every active lane aligned on this cycle, None
        meaning a read from an empty FIFO or a FIFO overflow. Returns the lanes that lose
        alignment after this cycle because of a header error or the vote."""
        lost = []
        if j == 0:
            for lane, value in reads.items():
                if not self.active(lane):
                    continue
                state = self.lanes[lane]
                state.words.append(value)
                if value is None:
                    self.flags |= FLAG_ALIGN
                    state.lost_at = 0
                    continue
                tc_count = (value >> 8) & 0xFF
                tower_count = value & 0xFF
                good = ((value >> 56) & 0xFF) == HEADER_MARKER \
                    and ((value >> 55) & 1) == int(self.bunch == 0) \
                    and ((value >> 36) & 0xFFF) == self.bunch \
                    and tc_count + tower_count + 2 <= 9 * self.p
                if not good:
                    state.header_error = True
                    state.lost_at = 0
                    self.flags |= FLAG_HEADER | FLAG_ALIGN
                    lost.append(lane)
                    continue
                state.usable = True
                state.tc_count = tc_count
                state.tower_count = tower_count
                self.usable0 |= 1 << lane
            self.t_max = max([s.tc_count for s in self.lanes if s.usable] + [0])
            for lane in range(LANES):
                if self.active(lane) and not self.usable0 >> lane & 1:
                    self.flags |= FLAG_ALIGN
            return lost

        # Reads of this word
        present = {}
        for lane, state in enumerate(self.lanes):
            if not state.usable:
                continue
            value = reads.get(lane)
            if value is None:
                state.usable = False
                state.lost_at = j
                self.flags |= FLAG_ALIGN
                continue
            state.words.append(value)
            present[lane] = value

        if self.time_mode:
            self._pairing_check(j, present)

        # TC section
        if j <= self.t_max:
            records = {lane: (value & 0xFFFFFFFF, value >> 32)
                       for lane, value in present.items()
                       if j <= self.lanes[lane].tc_count and self.record_lane(lane)}
            step = vote(self.open_row, records)
            cells = []
            for lane, pair in records.items():
                state = self.lanes[lane]
                for slot, record in enumerate(pair):
                    if not step.accepted[lane][slot]:
                        self._drop(lane)
                    elif record & 0x3FF:
                        if is_cell(record, self.cfg):
                            cell = calibrate(make_cell(record, 2 * lane + slot), self.cfg)
                            if self.time_mode:
                                self._time_cell(cell, lane, slot, j, present)
                            cells.append(cell)
                        else:
                            self._drop(lane)
                if lane in step.disagree:
                    state.disagreements += 1
                    if state.disagreements == DISAGREE_LIMIT:
                        # The record of that cycle stays accepted; the lane leaves after it
                        state.usable = False
                        state.lost_at = j + 1
                        self.flags |= FLAG_ALIGN
                        lost.append(lane)
            cycle = TcCycle(j, self.open_row, step.open_after, step.pair, cells)
            self.open_row = step.open_after
            self.tc_cycles.append(cycle)

        # Tower section
        for lane, value in present.items():
            state = self.lanes[lane]
            if not state.tc_count < j <= state.tc_count + state.tower_count:
                continue
            for slot, record in enumerate((value & 0xFFFFFFFF, value >> 32)):
                if not record >> 31:
                    continue
                tower = (record >> 16) & 0x7FF
                # A misplaced partial counts as a dropped record of its lane; a fifth partial
                # sets only the tower flag
                if tower % 16 != lane or (tower // 16) % 2 != slot:
                    self._drop(lane)
                    continue
                if self.partials[tower] == TOWER_PARTIALS_MAX:
                    self.tower_overflow = True
                    self.flags |= FLAG_TOWER
                    continue
                self.partials[tower] += 1
                self.towers[tower] += record & 0xFFFF

        # CRC word
        if j == 9 * self.p - 1:
            for lane in present:
                state = self.lanes[lane]
                words = state.words
                expected = zlib.crc32(b"".join(w.to_bytes(8, "little") for w in words[:-1]))
                if words[-1] & 0xFFFFFFFF != expected:
                    state.crc_error = True
                    self.flags |= FLAG_CRC
        return lost

    def _pairing_check(self, j, present):
        for group in range(TIME_GROUPS):
            lane = TIME_LANE_BASE + group
            value = present.get(lane)
            if value is None or j > self.lanes[lane].tc_count or self.failed[group] is not None:
                continue
            good = (value >> 60) & 3 == j % 4
            # A record lane that is not usable on this word stops the fold check, not the group
            if all(other in present for other in record_lanes(group)):
                good = good and value >> 62 == time_fold(
                    [present[other] for other in record_lanes(group)])
            if not good:
                self.failed[group] = j
                self.lanes[lane].time_check = 1

    def _time_cell(self, cell, lane, slot, j, present):
        group = time_group(lane)
        time_lane = TIME_LANE_BASE + group
        value = present.get(time_lane)
        if value is None or j > self.lanes[time_lane].tc_count:
            return
        cell.toa = (value >> (TOA_WIDTH * toa_field(lane, slot))) & TOA_MASK
        cell.timed = cell.toa != 0 and self.failed[group] is None

    def _drop(self, lane):
        self.lanes[lane].dropped += 1
        self.flags |= FLAG_DROP

    def result(self):
        cells = [cell for cycle in self.tc_cycles for cell in cycle.cells]
        error_lanes = 0
        for lane, state in enumerate(self.lanes):
            if state.header_error or state.crc_error or state.dropped or state.lost_at is not None \
                    or state.time_check:
                error_lanes |= 1 << lane
        return FrontendResult(
            tc_cycles=self.tc_cycles,
            t_max=self.t_max,
            cells=cells,
            total=sum(cell.E for cell in cells),
            usable0=self.usable0,
            error_lanes=error_lanes,
            flags=self.flags,
            towers=self.towers,
            tower_overflow=self.tower_overflow,
            lanes=self.lanes,
        )


def process_event(lane_words, p, bunch, lane_mask=None, aligned=0xFFFF, cfg=None):
    """The whole event from the 9P words read on each lane (a lane entry may be None)."""
    cfg = cfg if cfg is not None else Config()
    front = EventFrontend(cfg, p, bunch, lane_mask)
    alive = {lane for lane in range(LANES)
             if aligned >> lane & 1 and front.active(lane) and lane_words[lane] is not None}
    for j in range(9 * p):
        reads = {lane: lane_words[lane][j] for lane in alive}
        for lane in front.step(j, reads):
            alive.discard(lane)
    return front.result()
