import zlib
from dataclasses import dataclass, field

from . import frontend
from .config import LANES

HEADER_MARKER = 0xD5
ROW_MAX = 63
MASK64 = (1 << 64) - 1


# RECORD AND WORD FORMATS
def tc_record(layer, row, phi, kind, energy):
    assert 0 <= layer < 64 and 0 <= row < 64 and 0 <= phi < 256
    assert 0 <= kind < 4 and 0 <= energy < 1024
    return (layer << 26) | (row << 20) | (phi << 12) | (kind << 10) | energy


def tc_fields(record):
    return {
        "layer": (record >> 26) & 0x3F,
        "row": (record >> 20) & 0x3F,
        "phi": (record >> 12) & 0xFF,
        "type": (record >> 10) & 0x3,
        "e": record & 0x3FF,
    }


def padding_record(row):
    return tc_record(0, row, 0, 0, 0)


def tower_record(tower, energy, valid=1):
    assert 0 <= tower < 2048 and 0 <= energy < 65536
    return (valid << 31) | (tower << 16) | energy


def tower_fields(record):
    return {
        "valid": (record >> 31) & 1,
        "tower": (record >> 16) & 0x7FF,
        "energy": record & 0xFFFF,
    }


def word(slot0, slot1):
    return (slot0 & 0xFFFFFFFF) | ((slot1 & 0xFFFFFFFF) << 32)


def header_word(bunch, tc_count, tower_count, bc0=None, marker=HEADER_MARKER):
    bc0 = (bunch == 0) if bc0 is None else bc0
    assert 0 <= tc_count < 256 and 0 <= tower_count < 256
    return ((marker << 56) | (int(bool(bc0)) << 55) | ((bunch & 0xFFF) << 36)
            | (tc_count << 8) | tower_count)


def header_fields(value):
    return {
        "marker": (value >> 56) & 0xFF,
        "bc0": (value >> 55) & 1,
        "tag": (value >> 36) & 0xFFF,
        "tc_count": (value >> 8) & 0xFF,
        "tower_count": value & 0xFF,
    }


def crc32(words):
    return zlib.crc32(b"".join((value & MASK64).to_bytes(8, "little") for value in words))


def crc_word(words):
    return crc32(words)


def packet(p, bunch, tc_words, tower_words, bc0=None):
    """The 9P words of one lane: header, TC and tower sections, idle words and the CRC word."""
    length = 9 * p
    assert 1 + len(tc_words) + len(tower_words) + 1 <= length
    words = [header_word(bunch, len(tc_words), len(tower_words), bc0)]
    words += list(tc_words) + list(tower_words)
    words += [0] * (length - 1 - len(words))
    words.append(crc32(words))
    return words


def idle_packet(p, bunch):
    return packet(p, bunch, [], [])


# REFERENCE SENDER
class SenderError(Exception):
    pass


class FitError(SenderError):
    """The event's records or towers do not fit in its packets."""


@dataclass
class SentEvent:
    lanes: list                     # 16 lists of 9P words
    tc_counts: list
    tower_counts: list
    cycles: list = field(default_factory=list)   # per TC cycle, {lane: (record0, record1)}
    time_words: dict = field(default_factory=dict)  # time lane -> its TC words


def _sorted_cells(cells):
    return sorted(cells, key=lambda cell: cell.row)


def plan_tc(cells, lanes_at, t_max, p, placement=None):
    """Place the cells cycle by cycle on the lanes that lanes_at(k) gives for TC cycle k, by the
    sender's rules of the input contract: at most two consecutive rows per cycle, none below the
    floor and none above the reach plus 2.

    placement, when given, receives per TC cycle {lane: (cell or None, cell or None)}.
    """
    remaining = _sorted_cells(cells)
    floor = reach = 0
    cycles = []
    k = 0
    while True:
        k += 1
        if t_max is None and not remaining:
            break
        if t_max is not None and k > t_max:
            break
        if k > 9 * p - 2:
            raise FitError("cells do not fit in the TC section")
        lanes = lanes_at(k)
        records = {}
        if lanes:
            count = len(lanes)
            top = min(reach + 2, ROW_MAX)
            chosen = []
            high = top
            if remaining and remaining[0].row <= top:
                first = remaining[0].row
                if first < floor:
                    raise SenderError("row %d lies below the floor %d" % (first, floor))
                high = min(first + 1, top)
                taken = 0
                while (taken < 2 * count and taken < len(remaining)
                       and remaining[taken].row <= high):
                    taken += 1
                chosen = remaining[:taken]
                del remaining[:taken]

            # Padding takes the higher row, so a cycle with room advances the floor and reach
            flat = [tc_record(cell.layer, cell.row, cell.phi, cell.type, cell.e)
                    for cell in chosen]
            flat += [padding_record(high)] * (2 * count - len(flat))

            # Lane by lane, unless that leaves the reach too low for the rows of the next cycle
            # and slot 0 of every lane first raises it, which keeps dense events in their packets
            order = [(2 * index, 2 * index + 1) for index in range(count)]
            if remaining:
                last = remaining[min(len(remaining), 2 * count) - 1].row
                wanted = min(remaining[0].row + 1, last)
                lane_reach = frontend.record_row(flat[1])
                slot_reach = frontend.record_row(flat[count])
                if wanted > lane_reach + 2 and slot_reach > lane_reach:
                    order = [(index, count + index) for index in range(count)]
            for index, lane in enumerate(lanes):
                records[lane] = (flat[order[index][0]], flat[order[index][1]])
            floor = max(floor, max(frontend.record_row(pair[1]) for pair in records.values()))
            reach = max(reach, min(frontend.record_row(pair[1]) for pair in records.values()))
            if placement is not None:
                padded = list(chosen) + [None] * (2 * count - len(chosen))
                placement.append({lane: (padded[order[index][0]], padded[order[index][1]])
                                  for index, lane in enumerate(lanes)})
        elif placement is not None:
            placement.append({})
        cycles.append(records)
    if remaining:
        raise FitError("%d cells left after the TC section" % len(remaining))
    return cycles


def check_rows(cycles):
    """Raises SenderError on a cycle that breaks the sender's row rules: more than two
    consecutive rows, a record below the floor, or a record above the reach plus 2."""
    floor = reach = 0
    for k, records in enumerate(cycles, 1):
        if not records:
            continue
        rows = [frontend.record_row(record) for pair in records.values() for record in pair]
        if max(rows) - min(rows) > 1:
            raise SenderError("cycle %d holds rows %d to %d" % (k, min(rows), max(rows)))
        if min(rows) < floor:
            raise SenderError("cycle %d has row %d below the floor %d" % (k, min(rows), floor))
        if max(rows) > reach + 2:
            raise SenderError("cycle %d has row %d above the reach %d plus 2"
                              % (k, max(rows), reach))
        slot1 = [frontend.record_row(pair[1]) for pair in records.values()]
        floor = max(floor, max(slot1))
        reach = max(reach, min(slot1))


def send_event(cells, p, bunch, lane_mask=0xFFFF, towers=(), tc_counts=None, cfg=None):
    """Build the 16 lanes' packets of one event.

    cells: objects with row, phi, layer, type and e (nonzero), and toa in time mode. towers:
    (tower, partial energy) pairs in the order they are sent. tc_counts: per-lane T, or None to
    use the fewest TC cycles on every active record lane and, in time mode, the largest T of
    its group on every active time lane.
    """
    time_mode = bool(cfg is not None and cfg.time_mode)
    active = [lane for lane in range(LANES) if lane_mask >> lane & 1]
    record_lanes = [lane for lane in active if not time_mode or lane < frontend.TIME_LANE_BASE]
    for cell in cells:
        if cell.e == 0:
            raise SenderError("a cell must have nonzero raw energy")
    if cells and not record_lanes:
        raise SenderError("no active lane")

    placement = []
    if tc_counts is None:
        cycles = plan_tc(cells, lambda k: record_lanes, None, p, placement)
        counts = [len(cycles) if lane in record_lanes else 0 for lane in range(LANES)]
        if time_mode:
            for group in range(frontend.TIME_GROUPS):
                lane = frontend.TIME_LANE_BASE + group
                if lane in active:
                    counts[lane] = max(counts[other] for other in frontend.record_lanes(group))
    else:
        counts = list(tc_counts)
        t_max = max([counts[lane] for lane in record_lanes] + [0])
        cycles = plan_tc(cells, lambda k: [lane for lane in record_lanes if k <= counts[lane]],
                         t_max, p, placement)

    slots = [[[], []] for _ in range(LANES)]
    for tower, energy in towers:
        lane = tower % 16
        if lane not in active:
            raise SenderError("tower %d travels on inactive lane %d" % (tower, lane))
        slots[lane][(tower // 16) % 2].append(tower_record(tower, energy))

    time_lanes = range(frontend.TIME_LANE_BASE, LANES) if time_mode else ()
    lanes = []
    tower_counts = []
    time_words = {}
    for lane in range(LANES):
        slot0, slot1 = slots[lane]
        length = max(len(slot0), len(slot1))
        tower_words = [word(slot0[i] if i < len(slot0) else 0, slot1[i] if i < len(slot1) else 0)
                       for i in range(length)]
        tower_counts.append(length)
        if lane in time_lanes:
            lanes.append(tower_words)
            continue
        tc_words = []
        for k in range(counts[lane]):
            record0, record1 = cycles[k].get(lane, (padding_record(0), padding_record(0)))
            tc_words.append(word(record0, record1))
        if 2 + len(tc_words) + len(tower_words) > 9 * p:
            raise FitError("lane %d packet overflows" % lane)
        lanes.append(packet(p, bunch, tc_words, tower_words))

    # Time words follow the record lanes' finished words, which their fold covers
    for lane in time_lanes:
        group = lane - frontend.TIME_LANE_BASE
        words = [time_word(group, k, placement, lanes) for k in range(1, counts[lane] + 1)]
        if 2 + len(words) + len(lanes[lane]) > 9 * p:
            raise FitError("lane %d packet overflows" % lane)
        time_words[lane] = words
        lanes[lane] = packet(p, bunch, words, lanes[lane])

    check_rows(cycles)
    result = accepted_whole(lanes, p, bunch, lane_mask, cfg, cells)
    if time_mode:
        if any(state.time_check for state in result.lanes):
            raise SenderError("a pairing check fails on the sent event")
        got = sorted(_key(cell) + (cell.toa, cell.timed) for cell in result.cells)
        expected = _sent_times(placement, counts, active)
        want = sorted(_key(cell) + expected[id(cell)] for cell in cells)
        if got != want:
            raise SenderError("a sent cell is not timed as placed")
    return SentEvent(lanes, counts, tower_counts, cycles, time_words)


def time_word(group, k, placement, lanes):
    """Word k of the TC section of time lane 12 + g: ToA fields, k mod 4 and the fold."""
    value = (k % 4) << 60
    placed = placement[k - 1] if k <= len(placement) else {}
    for lane in frontend.record_lanes(group):
        for slot, cell in enumerate(placed.get(lane, (None, None))):
            if cell is not None:
                value |= (getattr(cell, "toa", 0) & frontend.TOA_MASK) \
                    << (frontend.TOA_WIDTH * frontend.toa_field(lane, slot))
    fold = frontend.time_fold([lanes[lane][k] for lane in frontend.record_lanes(group)])
    return value | (fold << 62)


def _sent_times(placement, counts, active):
    """ToA and timed bit that the chip must give each placed cell of a clean time-mode event."""
    result = {}
    for k, placed in enumerate(placement, 1):
        for lane, pair in placed.items():
            time_lane = frontend.TIME_LANE_BASE + frontend.time_group(lane)
            for cell in pair:
                if cell is None:
                    continue
                toa = getattr(cell, "toa", 0)
                if time_lane not in active or k > counts[time_lane]:
                    toa = 0
                result[id(cell)] = (toa, toa != 0)
    return result


def _key(cell):
    return (cell.row, cell.phi, cell.layer, cell.type, cell.e)


def accepted_whole(lanes, p, bunch, lane_mask, cfg, cells):
    """The chip's result for the event's packets, which must flag no lane fault and accept every
    cell."""
    result = frontend.process_event(lanes, p, bunch, lane_mask, aligned=lane_mask, cfg=cfg)
    if result.flags & frontend.FLAGS_LANE_FAULTS:
        raise SenderError("the chip would flag the sent event: 0x%x" % result.flags)
    if sorted(_key(cell) for cell in result.cells) != sorted(_key(cell) for cell in cells):
        raise SenderError("the vote did not accept every sent cell")
    return result
