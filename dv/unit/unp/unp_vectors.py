#!/usr/bin/env python3
import os
import random
import sys

from abd_model.config import Config, LANES, LAYERS
from abd_model.frontend import calibrate, is_cell, make_cell, vote

# The unpacker's documented timing
WORD_LATENCY = 5
PULSE_LATENCY = 1
CFG_LATENCY = 1
DISAGREE_LIMIT = 4
ROW_CLOSED = 64
SLOTS = 2 * LANES

FLAG_CRC = 1 << 0
FLAG_HEADER = 1 << 1
FLAG_ALIGN = 1 << 2
FLAG_DROP = 1 << 3

ADDR_LAYER = 0x100
ADDR_TYPE = 0x140
ADDR_ROW = 0x180
ADDR_LANE_STAT = 0x200
STAT_DROPPED = 5
STAT_TIME_CHECK = 7

# Time mode: group g is record lanes 3g to 3g+2 with time lane 12+g
TIME_GROUPS = 4
TIME_BASE = 12
TOA_WIDTH = 10

STIM_FIELDS = [
    ("rst", 1), ("valid", 1), ("word", 8), ("first", 1), ("last", 1), ("seq", 16), ("epoch", 1),
    ("p", 5), ("bunch", 12), ("orbit", 32), ("data", 1024), ("usable", 16), ("tc", 16),
    ("tower", 16), ("tc_max", 8), ("header_error", 16), ("crc_error", 16), ("align_error", 16),
    ("cfg_valid", 1), ("cfg_write", 1), ("cfg_addr", 14), ("cfg_wdata", 32), ("cfg_bank", 1),
    ("cfg_copy", 1), ("stat_clear", 1), ("scalars0", 136), ("scalars1", 136),
]

EXPECT_FIELDS = [
    ("check", 1), ("misaligned", 16), ("valid", 1), ("word", 8), ("first", 1), ("last", 1),
    ("seq", 16), ("epoch", 1), ("tc", 1), ("tc_end", 1), ("open_row", 7), ("open_next", 7),
    ("pair", 6), ("cell_valid", 32), ("cell", 32 * 54), ("cell_toa", 32 * TOA_WIDTH),
    ("tower_valid", 32),
    ("tower_index", 32 * 11), ("tower_energy", 32 * 16), ("event_valid", 1), ("event_seq", 16),
    ("event_epoch", 1), ("event_p", 5), ("event_bunch", 12), ("event_orbit", 32),
    ("event_total", 32), ("event_flags", 10), ("event_usable", 16), ("event_error_lanes", 16),
    ("cfg_rdata", 32), ("cfg_hit", 1),
]


def pack(fields, values):
    packed = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < 1 << width, (name, value)
        packed = (packed << width) | value
    digits = (sum(width for _, width in fields) + 3) // 4
    return format(packed, "0%dx" % digits)


def scalar_vector(cfg):
    return (cfg.p | cfg.latency << 5 | cfg.out_count << 12 | cfg.lane_mask << 20
            | cfg.orbit_length << 36 | cfg.l1a_latency << 48 | cfg.throttle_depth << 58
            | cfg.rows << 62 | cfg.phi_bins << 69 | cfg.seed_threshold << 77
            | cfg.out_threshold << 99 | cfg.tree_count << 128 | time_mode(cfg) << 134
            | cfg.split_mode << 135)


def time_mode(cfg):
    return getattr(cfg, "time_mode", 0)


def parity_fold(words):
    """Bit 0: XOR of the even-numbered bits of the words, bit 1: of the odd-numbered bits."""
    even = 0
    odd = 0
    for word in words:
        for bit in range(0, 64, 2):
            even ^= (word >> bit) & 1
            odd ^= (word >> (bit + 1)) & 1
    return odd << 1 | even


def tc_record(row, phi, layer, kind, energy):
    return layer << 26 | row << 20 | phi << 12 | kind << 10 | energy


def tower_record(tower, energy, valid=1):
    return valid << 31 | tower << 16 | energy


def record_row(record):
    return (record >> 20) & 0x3F


# REFERENCE SENDER
def send_cells(cells, voting_lanes_of, rng, max_words):
    """Places cells (row, phi, layer, type, e) in row order over the voting lanes, following the
    sender rules of the input contract. Returns {word: {lane: (slot 0, slot 1)}}."""
    remaining = sorted(cells, key=lambda cell: cell[0])
    words = {}
    open_row = 0
    word = 1
    while remaining and word <= max_words:
        lanes = voting_lanes_of(word)
        if not lanes:
            word += 1
            continue
        next_row = remaining[0][0]
        if next_row >= open_row + 3:
            pair = open_row + 1
            chosen = []
        else:
            pair = open_row if next_row == open_row else open_row + 1
            chosen = []
            while remaining and len(chosen) < 2 * len(lanes) and remaining[0][0] <= pair + 1:
                chosen.append(remaining.pop(0))
        padding = tc_record(pair + 1, rng.randrange(192), rng.randrange(LAYERS), 0, 0)
        flat = [tc_record(*cell) for cell in chosen]
        flat += [padding] * (2 * len(lanes) - len(flat))
        records = {lane: (flat[2 * index], flat[2 * index + 1]) for index, lane in enumerate(lanes)}
        words[word] = records
        open_row = vote(open_row, records).open_after
        word += 1
    assert not remaining, "cells left over"
    return words, word - 1


class Event:
    def __init__(self, p, seq, epoch, bunch, orbit):
        self.p = p
        self.seq = seq
        self.epoch = epoch
        self.bunch = bunch
        self.orbit = orbit
        length = 9 * p
        self.data = [[0] * LANES for _ in range(length)]
        self.usable = [0] * length
        self.tc = [0] * length
        self.tower = [0] * length
        self.tc_max = 0
        self.header_error = 0
        self.crc_error = 0
        self.align_error = 0
        self.lost = {}          # lane -> first word at which lnk no longer reports it usable

    def length(self):
        return 9 * self.p


def build_event(rng, p, seq, epoch, usable, cells, towers=(), short_lanes=None, tc_words=None,
                bunch=0, orbit=0):
    """usable: lanes usable at word 0. short_lanes: {lane: T} for lanes with a smaller T."""
    event = Event(p, seq, epoch, bunch, orbit)
    short_lanes = short_lanes or {}
    lanes_usable = [lane for lane in range(LANES) if usable >> lane & 1]
    max_words = 9 * p - 2

    def voting_lanes_of(word):
        return [lane for lane in lanes_usable if word <= short_lanes.get(lane, max_words)]

    placed, used = send_cells(cells, voting_lanes_of, rng, max_words)
    t_common = used if tc_words is None else tc_words
    lane_t = {lane: min(t_common, short_lanes.get(lane, t_common)) for lane in lanes_usable}
    event.tc_max = max(lane_t.values(), default=0)

    for word, records in placed.items():
        for lane, (slot0, slot1) in records.items():
            event.data[word][lane] = slot1 << 32 | slot0
    # Padding-only words up to T for lanes that the sender did not need
    for lane in lanes_usable:
        for word in range(1, lane_t[lane] + 1):
            if word not in placed or lane not in placed[word]:
                filler = tc_record(63, 0, 0, 0, 0)
                event.data[word][lane] = filler << 32 | filler

    # Tower section
    tower_words = {lane: [] for lane in range(LANES)}
    for lane, slot, record in towers:
        tower_words[lane].append((slot, record))
    lane_w = {}
    for lane in lanes_usable:
        entries = tower_words[lane]
        words = []
        for slot, record in entries:
            if words and words[-1][slot] is None:
                words[-1][slot] = record
            else:
                words.append([None, None])
                words[-1][slot] = record
        lane_w[lane] = len(words)
        for index, pair in enumerate(words):
            slot0 = pair[0] if pair[0] is not None else tower_record(rng.randrange(2048), 0, 0)
            slot1 = pair[1] if pair[1] is not None else tower_record(rng.randrange(2048), 0, 0)
            event.data[lane_t[lane] + 1 + index][lane] = slot1 << 32 | slot0
        assert lane_t[lane] + lane_w[lane] + 2 <= 9 * p

    # Header, idle words and CRC word carry values the unpacker ignores
    for lane in range(LANES):
        event.data[0][lane] = 0xD5 << 56 | bunch << 36 | lane_t.get(lane, 0) << 8 | lane_w.get(lane, 0)
        event.data[-1][lane] = rng.getrandbits(64)
        for word in range(1, 9 * p - 1):
            in_packet = lane in lane_t and word <= lane_t[lane] + lane_w[lane]
            if not in_packet:
                event.data[word][lane] = rng.getrandbits(64)

    for word in range(9 * p):
        event.usable[word] = usable
        for lane in lanes_usable:
            if 1 <= word <= lane_t[lane]:
                event.tc[word] |= 1 << lane
            if lane_t[lane] < word <= lane_t[lane] + lane_w[lane]:
                event.tower[word] |= 1 << lane
    return event


def lose_lane(event, lane, word):
    """lnk drops a lane from word on and reports the alignment loss on the last word."""
    for index in range(word, event.length()):
        event.usable[index] &= ~(1 << lane)
    event.align_error |= 1 << lane


def random_cells(rng, rows, per_row, phi_bins=192, bad_layer=0.0):
    cells = []
    for row in rows:
        for _ in range(per_row(row)):
            layer = rng.randrange(47, 64) if rng.random() < bad_layer else rng.randrange(LAYERS)
            cells.append((row, rng.randrange(phi_bins), layer, rng.randrange(4),
                          rng.randrange(1, 1024)))
    return cells


# TIME LANES
def time_config(cfg, on, lane_mask=None):
    changed = cfg.copy()
    changed.time_mode = on
    if lane_mask is not None:
        changed.lane_mask = lane_mask
    return changed


def add_time_lanes(event, rng, groups, counts=None, zero=0.2):
    """Fills the time lanes of the groups with ToA words for their record lanes' words 1 to T,
    T being the record lanes' T unless counts gives the time lane its own."""
    counts = counts or {}
    record_t = event.tc_max
    for group in groups:
        lane = TIME_BASE + group
        count = counts.get(group, record_t)
        for word in range(1, count + 1):
            toas = [0 if rng.random() < zero else rng.randrange(1, 1024) for _ in range(6)]
            time_word = sum(toa << (TOA_WIDTH * field) for field, toa in enumerate(toas))
            fold = parity_fold(event.data[word][3 * group + member] for member in range(3))
            event.data[word][lane] = time_word | (word % 4) << 60 | fold << 62
            event.tc[word] |= 1 << lane
        for word in range(event.length()):
            event.usable[word] |= 1 << lane
        event.tc_max = max(event.tc_max, count)
    return event


def add_time_tower(event, lane, tower, energy):
    """A tower partial on a time lane's first word after its TC section."""
    word = max(index for index in range(event.length()) if event.tc[index] >> lane & 1) + 1
    slot = (tower // 16) % 2
    filler = tower_record(0, 0, 0)
    pair = [filler, filler]
    pair[slot] = tower_record(tower, energy)
    event.data[word][lane] = pair[1] << 32 | pair[0]
    event.tower[word] |= 1 << lane


# MODEL OF THE UNPACKER AT THE LINK BUS
class EventState:
    pass


class Model:
    def __init__(self):
        self.expect = {}
        self.last_misaligned = 0
        self.reset()

    def reset(self):
        self.tables = [Config(), Config()]
        self.scalars = [Config(), Config()]
        self.dropped = [0] * LANES
        self.pending_drops = [0] * LANES
        self.time_checks = [0] * TIME_GROUPS
        self.pending_checks = [0] * TIME_GROUPS
        self.state = None

    def out(self, cycle):
        return self.expect.setdefault(cycle, {"check": 1})

    def step(self, cycle, stim):
        if stim["rst"]:
            self.reset()
            # Output data registers without reset settle over two cycles of reset
            for later in list(self.expect):
                if later > cycle:
                    del self.expect[later]
            self.out(cycle + 1)["check"] = 0
            self.out(cycle + 2)["check"] = 0
            return

        self.scalars[0] = stim["scalar_cfg0"]
        self.scalars[1] = stim["scalar_cfg1"]

        # Configuration read answers from the state before this cycle's updates
        if stim["cfg_valid"]:
            hit, data = self.cfg_read(stim["cfg_addr"], stim["cfg_bank"])
            answer = self.out(cycle + CFG_LATENCY)
            answer["cfg_hit"] = int(hit)
            answer["cfg_rdata"] = data if hit and not stim["cfg_write"] else 0

        drops, checks = self.word(cycle, stim) if stim["valid"] else ([0] * LANES,
                                                                       [0] * TIME_GROUPS)

        # Counters take the increments of the previous word; a clear wins
        for lane in range(LANES):
            if stim["stat_clear"]:
                self.dropped[lane] = 0
            else:
                self.dropped[lane] = min(self.dropped[lane] + self.pending_drops[lane], 0xFFFFFFFF)
        self.pending_drops = drops
        for group in range(TIME_GROUPS):
            if stim["stat_clear"]:
                self.time_checks[group] = 0
            else:
                self.time_checks[group] = min(self.time_checks[group] + self.pending_checks[group],
                                              0xFFFFFFFF)
        self.pending_checks = checks

        if stim["cfg_copy"]:
            bank = stim["cfg_bank"]
            self.tables[bank] = self.tables[1 - bank].copy()
        elif stim["cfg_valid"] and stim["cfg_write"]:
            self.cfg_write(stim["cfg_addr"], stim["cfg_bank"], stim["cfg_wdata"])

    def cfg_read(self, addr, bank):
        table = self.tables[bank]
        if ADDR_LAYER <= addr < ADDR_LAYER + LAYERS:
            layer = addr - ADDR_LAYER
            return True, table.gain[layer] | table.region[layer] << 12
        if ADDR_TYPE <= addr < ADDR_TYPE + 4:
            return True, table.type_weight[addr - ADDR_TYPE]
        if ADDR_ROW <= addr < ADDR_ROW + 64:
            return True, table.prescale[addr - ADDR_ROW]
        if ADDR_LANE_STAT <= addr < ADDR_LANE_STAT + 8 * LANES and addr % 8 == STAT_DROPPED:
            return True, self.dropped[(addr - ADDR_LANE_STAT) // 8]
        if ADDR_LANE_STAT <= addr < ADDR_LANE_STAT + 8 * LANES and addr % 8 == STAT_TIME_CHECK:
            lane = (addr - ADDR_LANE_STAT) // 8
            return True, self.time_checks[lane - TIME_BASE] if lane >= TIME_BASE else 0
        return False, 0

    def cfg_write(self, addr, bank, data):
        table = self.tables[bank]
        if ADDR_LAYER <= addr < ADDR_LAYER + LAYERS:
            table.gain[addr - ADDR_LAYER] = data & 0xFFF
            table.region[addr - ADDR_LAYER] = (data >> 12) & 3
        elif ADDR_TYPE <= addr < ADDR_TYPE + 4:
            table.type_weight[addr - ADDR_TYPE] = data & 0xFF
        elif ADDR_ROW <= addr < ADDR_ROW + 64:
            table.prescale[addr - ADDR_ROW] = data & 0xFF

    def word(self, cycle, stim):
        out = self.out(cycle + WORD_LATENCY)
        drops = [0] * LANES
        first = stim["first"]
        if first:
            state = EventState()
            state.open_row = 0
            state.mask = 0
            state.disagreements = [0] * LANES
            state.t_max = stim["tc_max"]
            state.usable0 = stim["usable"]
            state.header = stim["header_error"]
            state.active = self.scalars[stim["epoch"]].lane_mask
            state.drop_lanes = 0
            state.misaligned = 0
            state.total = 0
            state.failed = [False] * TIME_GROUPS
            state.time_errors = 0
            self.state = state
        state = self.state

        epoch = stim["epoch"]
        cfg = self.tables[epoch].copy()
        cfg.rows = self.scalars[epoch].rows
        cfg.phi_bins = self.scalars[epoch].phi_bins

        data = stim["data"]
        lanes_word = [(data >> (64 * lane)) & ((1 << 64) - 1) for lane in range(LANES)]
        # A lane is usable on this word when lnk says so and the vote has not masked it
        usable_now = [lane for lane in range(LANES)
                      if stim["usable"] >> lane & 1 and not state.mask >> lane & 1]
        in_tc = [lane for lane in usable_now if stim["tc"] >> lane & 1]
        time_on = time_mode(self.scalars[epoch])
        time_lanes = range(TIME_BASE, TIME_BASE + TIME_GROUPS) if time_on else []
        voting = [lane for lane in in_tc if lane not in time_lanes]

        # Pairing check and timed groups
        checks = [0] * TIME_GROUPS
        timed_groups = []
        for group in range(TIME_GROUPS if time_on else 0):
            time_lane = TIME_BASE + group
            if time_lane not in in_tc:
                continue
            time_word = lanes_word[time_lane]
            members = [3 * group + member for member in range(3)]
            passed = (time_word >> 60) & 3 == stim["word"] % 4
            if all(member in usable_now for member in members):
                fold = parity_fold(lanes_word[member] for member in members)
                passed = passed and (time_word >> 62) & 3 == fold
            if not passed and not state.failed[group]:
                state.failed[group] = True
                checks[group] = 1
                state.time_errors |= 1 << time_lane
            if not state.failed[group]:
                timed_groups.append(group)
        towering = [lane for lane in range(LANES)
                    if stim["usable"] >> lane & 1 and stim["tower"] >> lane & 1
                    and not state.mask >> lane & 1]
        records = {lane: (lanes_word[lane] & 0xFFFFFFFF, lanes_word[lane] >> 32) for lane in voting}

        open_before = state.open_row
        out.update(valid=1, word=stim["word"], first=first, last=stim["last"], seq=stim["seq"],
                   epoch=epoch, open_row=open_before, tc=int(bool(in_tc)))
        cell_valid = 0
        cell_bits = 0
        cell_toa = 0
        misaligned = 0
        if voting:
            step = vote(open_before, records)
            out["pair"] = step.pair
            open_after = step.open_after
            for lane, pair in records.items():
                for slot, record in enumerate(pair):
                    if not step.accepted[lane][slot]:
                        drops[lane] += 1
                    elif record & 0x3FF:
                        if is_cell(record, cfg):
                            cell = calibrate(make_cell(record, 2 * lane + slot), cfg)
                            index = 2 * lane + slot
                            cell_valid |= 1 << index
                            value = (cell.row | cell.phi << 6 | cell.layer << 14 | cell.E << 20
                                     | cell.H << 36 | cell.region << 52)
                            cell_bits |= value << (54 * index)
                            state.total += cell.E
                            group = lane // 3
                            if group in timed_groups:
                                field = 2 * (lane - 3 * group) + slot
                                toa = (lanes_word[TIME_BASE + group] >> (TOA_WIDTH * field)) & 0x3FF
                                cell_toa |= toa << (TOA_WIDTH * index)
                        else:
                            drops[lane] += 1
                if lane in step.disagree:
                    state.disagreements[lane] += 1
                    if state.disagreements[lane] == DISAGREE_LIMIT:
                        misaligned |= 1 << lane
        else:
            # A time lane alone in its TC section makes a TC cycle with no voting lane
            if in_tc:
                out["pair"] = open_before
            open_after = open_before
        if stim["word"] == state.t_max:
            open_after = ROW_CLOSED
            out["tc_end"] = 1
        state.open_row = open_after
        out["open_next"] = open_after
        out["cell_valid"] = cell_valid
        out["cell"] = cell_bits
        out["cell_toa"] = cell_toa

        tower_valid = 0
        tower_index = 0
        tower_energy = 0
        for lane in towering:
            for slot in range(2):
                record = (lanes_word[lane] >> (32 * slot)) & 0xFFFFFFFF
                if not record >> 31:
                    continue
                tower = (record >> 16) & 0x7FF
                if tower % 16 != lane or (tower // 16) % 2 != slot:
                    drops[lane] += 1
                    continue
                index = 2 * lane + slot
                tower_valid |= 1 << index
                tower_index |= tower << (11 * index)
                tower_energy |= (record & 0xFFFF) << (16 * index)
        out["tower_valid"] = tower_valid
        out["tower_index"] = tower_index
        out["tower_energy"] = tower_energy

        if misaligned:
            self.out(cycle + PULSE_LATENCY)["misaligned"] = misaligned
        state.mask |= misaligned
        state.misaligned |= misaligned
        for lane in range(LANES):
            if drops[lane]:
                state.drop_lanes |= 1 << lane

        if stim["last"]:
            flags = 0
            if stim["crc_error"]:
                flags |= FLAG_CRC
            if state.header:
                flags |= FLAG_HEADER
            if (state.active & ~state.usable0) or stim["align_error"] or state.misaligned:
                flags |= FLAG_ALIGN
            if state.drop_lanes:
                flags |= FLAG_DROP
            out.update(event_valid=1, event_seq=stim["seq"], event_epoch=epoch, event_p=stim["p"],
                       event_bunch=stim["bunch"], event_orbit=stim["orbit"],
                       event_total=state.total, event_flags=flags,
                       event_usable=state.usable0,
                       event_error_lanes=(state.header | stim["crc_error"] | stim["align_error"]
                                          | state.misaligned | state.drop_lanes
                                          | state.time_errors))
        self.last_misaligned = misaligned
        return drops, checks


# TEST SEQUENCE
class Bench:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.model = Model()
        self.stims = []
        self.scalars = [Config(), Config()]
        self.cfg_ops = {}       # cycle -> operation
        self.seq = 0
        self.notes = []

    def base(self):
        return {"rst": 0, "valid": 0, "word": self.rng.randrange(256), "first": 0, "last": 0,
                "seq": self.rng.randrange(1 << 16), "epoch": self.rng.randrange(2),
                "p": 0, "bunch": 0, "orbit": 0, "data": self.rng.getrandbits(1024),
                "usable": self.rng.getrandbits(16), "tc": 0, "tower": 0,
                "tc_max": self.rng.randrange(256), "header_error": 0, "crc_error": 0,
                "align_error": 0, "cfg_valid": 0, "cfg_write": 0, "cfg_addr": 0, "cfg_wdata": 0,
                "cfg_bank": 0, "cfg_copy": 0, "stat_clear": 0,
                "scalar_cfg0": self.scalars[0], "scalar_cfg1": self.scalars[1]}

    def emit(self, stim):
        cycle = len(self.stims)
        if cycle in self.cfg_ops:
            stim.update(self.cfg_ops.pop(cycle))
        stim["scalars0"] = scalar_vector(stim["scalar_cfg0"])
        stim["scalars1"] = scalar_vector(stim["scalar_cfg1"])
        self.stims.append(stim)
        self.model.step(cycle, stim)
        return self.model.last_misaligned if stim["valid"] else 0

    def reset(self, cycles=4):
        for _ in range(cycles):
            stim = self.base()
            stim["rst"] = 1
            self.emit(stim)
        self.scalars = [Config(), Config()]

    def idle(self, cycles):
        for _ in range(cycles):
            self.emit(self.base())

    def cfg(self, delay, **operation):
        """Schedules a configuration operation a number of cycles from now."""
        cycle = len(self.stims) + delay
        while cycle in self.cfg_ops:
            cycle += 1
        op = {"cfg_valid": 0, "cfg_write": 0, "cfg_addr": 0, "cfg_wdata": 0, "cfg_bank": 0,
              "cfg_copy": 0, "stat_clear": 0}
        op.update(operation)
        self.cfg_ops[cycle] = op

    def run_event(self, event, lnk_reacts=True):
        """Drives the event word by word. lnk drops a lane two words after the unpacker flags it."""
        self.model.last_misaligned = 0
        for word in range(event.length()):
            stim = self.base()
            lanes = 0
            for lane in range(LANES):
                lanes |= event.data[word][lane] << (64 * lane)
            stim.update(valid=1, word=word, first=int(word == 0),
                        last=int(word == event.length() - 1), seq=event.seq, epoch=event.epoch,
                        p=event.p, bunch=event.bunch, orbit=event.orbit, data=lanes,
                        usable=event.usable[word], tc=event.tc[word], tower=event.tower[word],
                        tc_max=event.tc_max,
                        header_error=event.header_error if word == 0 else 0,
                        crc_error=event.crc_error if word == event.length() - 1 else 0,
                        align_error=event.align_error if word == event.length() - 1 else 0)
            misaligned = self.emit(stim)
            if misaligned and lnk_reacts:
                for lane in range(LANES):
                    if misaligned >> lane & 1:
                        lose_lane(event, lane, word + 2)
        self.seq += 1

    def new_event(self, p=6, epoch=0, **kwargs):
        return build_event(self.rng, p, self.seq, epoch, bunch=self.rng.randrange(4096),
                           orbit=self.rng.getrandbits(32), **kwargs)

    def write(self, path):
        with open(os.path.join(path, "stimulus.hex"), "w") as handle:
            for stim in self.stims:
                handle.write(pack(STIM_FIELDS, stim) + "\n")
        cycles = len(self.stims)
        with open(os.path.join(path, "expected.hex"), "w") as handle:
            for cycle in range(cycles):
                handle.write(pack(EXPECT_FIELDS, self.model.expect.get(cycle, {"check": 1})) + "\n")
        with open(os.path.join(path, "cycles.txt"), "w") as handle:
            handle.write("%d\n" % cycles)


def main():
    path = sys.argv[1]
    # Seed 1 gives the vectors that CI has always run
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    bench = Bench(seed=20261219 + seed)
    rng = bench.rng
    all_lanes = 0xFFFF

    bench.reset()
    bench.idle(3)

    # Dense rows at full occupancy
    cells = random_cells(rng, range(64), lambda row: rng.randrange(6, 14))
    bench.run_event(bench.new_event(p=6, usable=all_lanes, cells=cells))

    # Two rows per cycle over 64 rows in 32 words: every lane carries one cell of each row
    event = bench.new_event(p=6, usable=all_lanes, cells=[], tc_words=32)
    for word in range(1, 33):
        for lane in range(LANES):
            low, high = random_cells(rng, [2 * word - 2, 2 * word - 1], lambda row: 1)
            event.data[word][lane] = tc_record(*high) << 32 | tc_record(*low)
    bench.run_event(event)

    # Sparse rows with gaps, so padding-only words advance the open row
    cells = random_cells(rng, sorted(rng.sample(range(64), 12)), lambda row: rng.randrange(1, 4))
    bench.run_event(bench.new_event(p=6, usable=all_lanes, cells=cells))

    # A lone record in the next row is accepted and does not close the current row
    cells = random_cells(rng, [10], lambda row: 64) + random_cells(rng, [11], lambda row: 20)
    event = bench.new_event(p=6, usable=all_lanes, cells=cells)
    full_words = [word for word in range(1, event.tc_max + 1)
                  if all(record_row(event.data[word][lane] >> (32 * slot)) == 10
                         for lane in range(LANES) for slot in range(2))]
    assert len(full_words) >= 2
    word = full_words[1]
    lone = event.data[word][15] >> 32
    lone = (lone & ~(0x3F << 20)) | 11 << 20
    event.data[word][15] = lone << 32 | (event.data[word][15] & 0xFFFFFFFF)
    bench.run_event(event)

    # One faulty lane in mid-row: its out-of-pair records drop until it is declared misaligned
    cells = random_cells(rng, range(40), lambda row: 12)
    event = bench.new_event(p=6, usable=all_lanes, cells=cells)
    for word in range(8, 20):
        slot0 = event.data[word][5] & 0xFFFFFFFF
        slot1 = event.data[word][5] >> 32
        moved = [(record & ~(0x3F << 20)) | ((record_row(record) + 9) % 64) << 20
                 for record in (slot0, slot1)]
        if word % 2:
            moved[0] = slot0
        event.data[word][5] = moved[1] << 32 | moved[0]
    bench.run_event(event)

    # A lane slipping one word in the TC section
    cells = random_cells(rng, range(64), lambda row: rng.randrange(8, 12))
    event = bench.new_event(p=6, usable=all_lanes, cells=cells)
    for word in range(event.tc_max, 14, -1):
        event.data[word][3] = event.data[word - 1][3]
    bench.run_event(event)

    # Same slip without lnk reacting, so the unpacker mask alone removes the lane
    cells = random_cells(rng, range(64), lambda row: rng.randrange(8, 12))
    event = bench.new_event(p=6, usable=all_lanes, cells=cells)
    for word in range(event.tc_max, 10, -1):
        event.data[word][12] = event.data[word - 1][12]
    bench.run_event(event, lnk_reacts=False)

    # Bad layers, and geometry limits from the event's own bank
    bench.scalars[1] = bench.scalars[1].copy()
    bench.scalars[1].rows = 48
    bench.scalars[1].phi_bins = 150
    cells = random_cells(rng, range(64), lambda row: rng.randrange(2, 6), bad_layer=0.1)
    bench.run_event(bench.new_event(p=6, epoch=1, usable=all_lanes, cells=cells))

    # Tower partials in the right and the wrong lane or slot, with zero-suppressed fillers
    towers = []
    for tower in rng.sample(range(2048), 60):
        lane, slot = tower % 16, (tower // 16) % 2
        towers.append((lane, slot, tower_record(tower, rng.randrange(1 << 16))))
    for tower in rng.sample(range(2048), 10):
        lane, slot = tower % 16, (tower // 16) % 2
        towers.append(((lane + 1) % 16, slot, tower_record(tower, rng.randrange(1 << 16))))
        towers.append((lane, 1 - slot, tower_record(tower, rng.randrange(1 << 16))))
    cells = random_cells(rng, range(20), lambda row: 6)
    bench.run_event(bench.new_event(p=6, usable=all_lanes, cells=cells, towers=towers))

    # Lane errors: header error, a hunting lane, an empty read at word 0, CRC errors, a lane lost
    # by lnk and short lanes. lnk reports the header error and the empty read as alignment losses
    # too, and the hunting lane 9 only clears its usable bit.
    cells = random_cells(rng, range(50), lambda row: rng.randrange(3, 9))
    usable = all_lanes & ~(1 << 7) & ~(1 << 9) & ~(1 << 10)
    event = bench.new_event(p=8, usable=usable, cells=cells, short_lanes={2: 10, 14: 15})
    event.header_error = 1 << 7
    event.crc_error = 1 << 4 | 1 << 11
    event.align_error = 1 << 7 | 1 << 10
    lose_lane(event, 6, 20)
    bench.run_event(event)

    # A clean event with one lane still hunting sets the alignment flag and no error lane
    cells = random_cells(rng, sorted(rng.sample(range(64), 20)), lambda row: rng.randrange(1, 6))
    bench.run_event(bench.new_event(p=6, usable=all_lanes & ~(1 << 8), cells=cells))

    # No TC words at all, so the section ends on word 0
    towers = [(tower % 16, (tower // 16) % 2, tower_record(tower, 100 + tower))
              for tower in range(0, 400, 37)]
    bench.run_event(bench.new_event(p=6, usable=all_lanes, cells=[], towers=towers, tc_words=0))
    bench.idle(7)

    # Table writes to the shadow bank, statistics, commit by bank copy
    bench.cfg(0, cfg_valid=1, cfg_addr=ADDR_LANE_STAT + 8 * 5 + 5)
    for offset in range(1, 20):
        layer = rng.randrange(LAYERS)
        bench.cfg(offset, cfg_valid=1, cfg_write=1, cfg_addr=ADDR_LAYER + layer, cfg_bank=1,
                  cfg_wdata=rng.getrandbits(32) & 0x1F3FFF)
    for kind in range(4):
        bench.cfg(20 + kind, cfg_valid=1, cfg_write=1, cfg_addr=ADDR_TYPE + kind, cfg_bank=1,
                  cfg_wdata=rng.randrange(256))
    for offset in range(24, 44):
        bench.cfg(offset, cfg_valid=1, cfg_write=1, cfg_addr=ADDR_ROW + rng.randrange(64),
                  cfg_bank=1, cfg_wdata=rng.getrandbits(11))
    for offset in range(44, 56):
        bench.cfg(offset, cfg_valid=1, cfg_addr=ADDR_LAYER + rng.randrange(LAYERS),
                  cfg_bank=offset % 2)
    bench.cfg(56, cfg_valid=1, cfg_addr=ADDR_LAYER + LAYERS)
    bench.cfg(57, cfg_valid=1, cfg_addr=ADDR_TYPE + 4)
    bench.cfg(58, cfg_valid=1, cfg_addr=ADDR_LANE_STAT + 5 * 8 + 4)
    bench.cfg(59, cfg_valid=1, cfg_write=1, cfg_addr=ADDR_LANE_STAT + 5 * 8 + 5,
              cfg_wdata=0x1234)
    bench.cfg(60, cfg_valid=1, cfg_addr=ADDR_ROW + 63, cfg_bank=1)
    for lane in range(LANES):
        bench.cfg(61 + lane, cfg_valid=1, cfg_addr=ADDR_LANE_STAT + 8 * lane + 5)
    cells = random_cells(rng, range(64), lambda row: rng.randrange(4, 10))
    bench.run_event(bench.new_event(p=12, epoch=0, usable=all_lanes, cells=cells))
    cells = random_cells(rng, range(64), lambda row: rng.randrange(4, 10))
    bench.scalars[1] = Config()
    bench.run_event(bench.new_event(p=6, epoch=1, usable=all_lanes, cells=cells))
    bench.idle(6)
    bench.cfg(0, cfg_copy=1, cfg_bank=0)
    bench.cfg(1, stat_clear=1)
    for offset in range(2, 12):
        bench.cfg(offset, cfg_valid=1, cfg_addr=ADDR_LAYER + rng.randrange(LAYERS),
                  cfg_bank=offset % 2)
    bench.cfg(12, cfg_valid=1, cfg_addr=ADDR_LANE_STAT + 5)
    bench.idle(14)
    cells = random_cells(rng, range(64), lambda row: rng.randrange(4, 10))
    bench.run_event(bench.new_event(p=6, epoch=0, usable=all_lanes, cells=cells))

    # Statistics cleared on the cycle an increment arrives
    cells = random_cells(rng, range(30), lambda row: 8)
    event = bench.new_event(p=6, usable=all_lanes, cells=cells)
    for word in range(3, 6):
        event.data[word][0] = (event.data[word][0] & ~(0x3F << 20)) | 40 << 20
    bench.cfg(5, stat_clear=1)
    bench.cfg(6, cfg_valid=1, cfg_addr=ADDR_LANE_STAT + 5)
    bench.cfg(9, cfg_valid=1, cfg_addr=ADDR_LANE_STAT + 5)
    bench.run_event(event)

    # Random events back to back, with a lane mask and random faults
    for index in range(10):
        usable = all_lanes & ~rng.getrandbits(16) if index % 3 == 0 else all_lanes
        if not usable:
            usable = 1
        rows = sorted(rng.sample(range(64), rng.randrange(1, 64)))
        p = rng.choice([6, 7, 9])
        lanes = bin(usable).count("1")
        budget = 2 * lanes * (9 * p - 3) // 3
        cells = random_cells(rng, rows, lambda row: rng.randrange(0, 6))[:budget]
        if rng.random() < 0.5:
            bench.scalars[0] = bench.scalars[0].copy()
            bench.scalars[0].lane_mask = rng.getrandbits(16) | usable
        event = bench.new_event(p=p, usable=usable, cells=cells)
        if rng.random() < 0.5 and event.tc_max > 8:
            lane = rng.choice([lane for lane in range(LANES) if usable >> lane & 1])
            for word in range(event.tc_max, event.tc_max // 2, -1):
                event.data[word][lane] = event.data[word - 1][lane]
        bench.cfg(rng.randrange(40), cfg_valid=1,
                  cfg_addr=ADDR_LANE_STAT + 8 * rng.randrange(16) + 5)
        bench.run_event(event)
        if index % 4 == 3:
            bench.idle(rng.randrange(1, 5))

    # Core reset in mid-traffic, and an event in the first cycle after it
    cells = random_cells(rng, range(64), lambda row: 8)
    event = bench.new_event(p=6, usable=all_lanes, cells=cells)
    for word in range(30):
        stim = bench.base()
        lanes = 0
        for lane in range(LANES):
            lanes |= event.data[word][lane] << (64 * lane)
        stim.update(valid=1, word=word, first=int(word == 0), seq=event.seq, data=lanes,
                    usable=event.usable[word], tc=event.tc[word], tower=event.tower[word],
                    tc_max=event.tc_max, p=6)
        bench.emit(stim)
    bench.cfg(0, cfg_valid=1, cfg_addr=ADDR_LANE_STAT + 5)
    bench.reset()
    cells = random_cells(rng, range(64), lambda row: 8)
    bench.run_event(bench.new_event(p=6, usable=all_lanes, cells=cells))
    bench.cfg(0, cfg_valid=1, cfg_addr=ADDR_LANE_STAT + 5)
    bench.cfg(1, cfg_valid=1, cfg_addr=ADDR_LAYER + 3, cfg_bank=1)
    bench.idle(12)

    # Table writes and reads on bank 0, then a copy into bank 1 and an event on it
    for offset in range(8):
        bench.cfg(offset, cfg_valid=1, cfg_write=1, cfg_addr=ADDR_LAYER + rng.randrange(LAYERS),
                  cfg_wdata=rng.getrandbits(32) & 0x1F3FFF)
    for kind in range(4):
        bench.cfg(8 + kind, cfg_valid=1, cfg_write=1, cfg_addr=ADDR_TYPE + kind,
                  cfg_wdata=rng.randrange(256))
    for offset in range(12, 20):
        bench.cfg(offset, cfg_valid=1, cfg_write=1, cfg_addr=ADDR_ROW + rng.randrange(64),
                  cfg_wdata=rng.getrandbits(11))
    for offset in range(20, 28):
        bench.cfg(offset, cfg_valid=1, cfg_addr=(ADDR_TYPE + offset % 4, ADDR_ROW + offset)[offset % 2],
                  cfg_bank=offset // 24)
    bench.cfg(28, cfg_copy=1, cfg_bank=1)
    bench.cfg(29, cfg_valid=1, cfg_addr=ADDR_TYPE + 2, cfg_bank=1)
    bench.idle(32)
    cells = random_cells(rng, range(64), lambda row: rng.randrange(4, 10))
    bench.run_event(bench.new_event(p=6, epoch=1, usable=all_lanes, cells=cells))
    bench.idle(12)

    # TIME MODE
    # Epoch 0 runs in time mode from here on, epoch 1 keeps it clear
    record_lanes = 0x0FFF
    bench.scalars[0] = time_config(bench.scalars[0], 1, all_lanes)
    bench.scalars[1] = time_config(Config(), 0)
    all_groups = range(TIME_GROUPS)

    def time_event(cells, p=6, usable=record_lanes, groups=all_groups, counts=None, zero=0.2,
                   epoch=0, **kwargs):
        event = bench.new_event(p=p, epoch=epoch, usable=usable, cells=cells, **kwargs)
        return add_time_lanes(event, rng, groups, counts, zero)

    def time_reads(delay):
        for group in all_groups:
            bench.cfg(delay + group, cfg_valid=1,
                      cfg_addr=ADDR_LANE_STAT + 8 * (TIME_BASE + group) + STAT_TIME_CHECK)
        bench.cfg(delay + 4, cfg_valid=1, cfg_addr=ADDR_LANE_STAT + 8 * 2 + STAT_TIME_CHECK)

    # Full record lanes, timed and untimed cells, 24 records per cycle, a tower on a time lane
    cells = random_cells(rng, range(64), lambda row: rng.randrange(8, 12))
    event = time_event(cells)
    add_time_tower(event, 13, 13 + 16 * 5, 777)
    bench.run_event(event)

    # A word lost on time lane 13 fails the index check from word 10
    cells = random_cells(rng, range(64), lambda row: rng.randrange(6, 10))
    event = time_event(cells, zero=0.0)
    for word in range(10, event.tc_max):
        event.data[word][13] = event.data[word + 1][13]
    bench.run_event(event)

    # A wrong fold on time lane 14 at word 7, and a word lost on record lane 1 in group 0
    cells = random_cells(rng, range(64), lambda row: rng.randrange(6, 10))
    event = time_event(cells, zero=0.0)
    event.data[7][14] ^= 1 << 62
    for word in range(event.tc_max, 12, -1):
        event.data[word][1] = event.data[word - 1][1]
    time_reads(40)
    bench.run_event(event)

    # Record lane 4 inactive and record lane 7 lost at word 15: the fold check stops in their
    # groups, so wrong folds there fail nothing and the index check keeps the groups timed
    bench.scalars[0] = time_config(bench.scalars[0], 1, all_lanes & ~(1 << 4))
    cells = random_cells(rng, range(64), lambda row: rng.randrange(4, 8))
    event = time_event(cells, usable=record_lanes & ~(1 << 4))
    for word in range(1, event.tc_max + 1):
        event.data[word][13] ^= 1 << 63
        if word >= 15:
            event.data[word][14] ^= 1 << 62
    lose_lane(event, 7, 15)
    bench.run_event(event)

    # Time lane 15 inactive: its group is untimed and its wrong index words count nothing
    bench.scalars[0] = time_config(bench.scalars[0], 1, all_lanes & ~(1 << 15))
    cells = random_cells(rng, range(64), lambda row: rng.randrange(4, 8))
    event = time_event(cells, groups=[0, 1, 2])
    for word in range(1, event.tc_max + 1):
        event.data[word][15] = rng.getrandbits(64)
    time_reads(30)
    bench.run_event(event)
    bench.scalars[0] = time_config(bench.scalars[0], 1, all_lanes)

    # Time lane 12 ends its TC section at word 10, time lane 13 runs 3 words past its record
    # lanes (TC cycles with no voting lane, folds over their tower and idle words), and time
    # lane 14 is lost at word 20
    cells = random_cells(rng, range(40), lambda row: rng.randrange(4, 8))
    event = bench.new_event(p=8, usable=record_lanes, cells=cells)
    record_t = event.tc_max
    add_time_lanes(event, rng, all_groups, {0: 10, 1: record_t + 3})
    lose_lane(event, 14, 20)
    bench.run_event(event)

    # Only a time lane inside its TC section on one cycle, with no cells at all
    event = time_event([], tc_words=0, groups=[2], counts={2: 4})
    bench.run_event(event)

    # TIME_MODE clear on epoch 1 right behind a time-mode event, with time words on lanes 12 to 15
    cells = random_cells(rng, range(64), lambda row: rng.randrange(4, 8))
    bench.run_event(time_event(cells))
    cells = random_cells(rng, range(64), lambda row: rng.randrange(4, 8))
    event = bench.new_event(p=6, epoch=1, usable=all_lanes, cells=cells)
    bench.run_event(event)
    cells = random_cells(rng, range(64), lambda row: rng.randrange(4, 8))
    bench.run_event(time_event(cells))
    time_reads(20)
    bench.idle(10)

    # Random time-mode events with lost words on any lane, some back to back with epoch 1
    for index in range(8):
        epoch = 1 if index % 4 == 3 else 0
        usable = record_lanes if epoch == 0 else all_lanes
        cells = random_cells(rng, sorted(rng.sample(range(64), rng.randrange(8, 64))),
                             lambda row: rng.randrange(0, 8))
        p = rng.choice([6, 7, 9])
        budget = 2 * bin(usable).count("1") * (9 * p - 3) // 3
        cells = cells[:budget]
        if epoch == 0:
            event = time_event(cells, p=p, zero=rng.random() * 0.5)
        else:
            event = bench.new_event(p=p, epoch=1, usable=usable, cells=cells)
        if rng.random() < 0.7 and event.tc_max > 8:
            lane = rng.randrange(LANES)
            start = rng.randrange(2, event.tc_max)
            for word in range(start, event.tc_max):
                event.data[word][lane] = event.data[word + 1][lane]
        if rng.random() < 0.3:
            event.data[rng.randrange(1, max(2, event.tc_max))][TIME_BASE + rng.randrange(4)] ^= \
                1 << rng.randrange(60, 64)
        bench.run_event(event)
    time_reads(2)
    bench.idle(8)

    # Statistics clear, then the counters read zero and count again
    bench.cfg(0, stat_clear=1)
    time_reads(2)
    bench.idle(8)
    cells = random_cells(rng, range(64), lambda row: rng.randrange(4, 8))
    event = time_event(cells, zero=0.0)
    event.data[5][15] ^= 1 << 60
    event.data[9][15] ^= 1 << 61
    bench.run_event(event)
    time_reads(2)
    bench.idle(12)

    os.makedirs(path, exist_ok=True)
    bench.write(path)
    print("unp vectors: %d cycles, %d events" % (len(bench.stims), bench.seq))


if __name__ == "__main__":
    main()
