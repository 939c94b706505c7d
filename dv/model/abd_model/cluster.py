from dataclasses import dataclass, field

import numpy as np

from .config import ROWS, PHI_BINS
from . import split

HIST_MAX = (1 << 20) - 1
SEEDS_MAX = 128
SEED_WINDOW = 32
SEED_DELAY = 14
Q_CAP = 40
DEADLINE = 42           # K
GROUP_SIZE = 4


@dataclass
class Cell:
    slot: int           # 2 * lane + record slot
    row: int
    phi: int
    layer: int
    type: int
    e: int              # raw energy
    E: int = 0          # calibrated, weighted energy
    H: int = 0          # histogram energy
    region: int = 0
    toa: int = 0        # time of arrival from the group's time word, 0 when none
    timed: bool = False


@dataclass
class TcCycle:
    k: int              # word index in the packet, TC cycles start at 1
    open_before: int
    open_after: int
    pair: int           # c of the pair {c, c+1}
    cells: list = field(default_factory=list)


@dataclass
class Word:
    k: int
    pair: int
    floor: int
    release_row: int    # g
    stored: bool
    ready: int          # releasable cycle, relative to word 0
    cells: list = field(default_factory=list)


@dataclass
class ClusterSums:
    E: int = 0
    Ex: int = 0
    Ex2: int = 0
    Ey: int = 0
    Ey2: int = 0
    El: int = 0
    El2: int = 0
    Er: list = field(default_factory=lambda: [0, 0, 0])
    count: int = 0
    first: int = 0
    last: int = 0
    Et: int = 0         # energy of the timed cells
    Ett: int = 0        # E times ToA over the timed cells
    shared: int = 0     # shared member cells, saturated at 127


# HISTOGRAM AND SMOOTHING
def histogram(cells, cfg):
    hist = np.zeros((ROWS, PHI_BINS), dtype=np.int64)
    for cell in cells:
        if cell.row < cfg.rows and cell.phi < cfg.phi_bins:
            hist[cell.row, cell.phi] += cell.H
    return np.minimum(hist, HIST_MAX)


def smooth(hist, cfg):
    rows, phi_bins = cfg.rows, cfg.phi_bins
    inside = np.zeros((ROWS, PHI_BINS), dtype=np.int64)
    inside[:rows, :phi_bins] = hist[:rows, :phi_bins]

    margin = 6
    padded = np.zeros((ROWS, PHI_BINS + 2 * margin), dtype=np.int64)
    padded[:, margin:margin + PHI_BINS] = inside
    s1 = np.zeros((ROWS, PHI_BINS), dtype=np.int64)
    for row in range(rows):
        width = cfg.half_width[row]
        for offset in range(-width, width + 1):
            shifted = padded[row, margin + offset:margin + offset + PHI_BINS]
            s1[row] += shifted >> abs(offset)
    s1[:, phi_bins:] = 0

    above = np.zeros_like(s1)
    below = np.zeros_like(s1)
    above[1:] = s1[:-1]
    below[:-1] = s1[1:]
    s2 = (above + 2 * s1 + below) >> 2
    s2[rows:, :] = 0
    s2[:, phi_bins:] = 0
    return s2


# SEEDS
def local_maxima(smoothed, cfg):
    rows, phi_bins = cfg.rows, cfg.phi_bins
    padded = np.zeros((ROWS + 2, PHI_BINS + 2), dtype=np.int64)
    padded[1:rows + 1, 1:phi_bins + 1] = smoothed[:rows, :phi_bins]
    centre = padded[1:-1, 1:-1]

    def neighbour(drow, dphi):
        return padded[1 + drow:ROWS + 1 + drow, 1 + dphi:PHI_BINS + 1 + dphi]

    mask = centre >= cfg.seed_threshold
    for drow, dphi in ((-1, -1), (-1, 0), (-1, 1), (0, -1)):
        mask &= centre > neighbour(drow, dphi)
    for drow, dphi in ((0, 1), (1, -1), (1, 0), (1, 1)):
        mask &= centre >= neighbour(drow, dphi)
    mask[rows:, :] = False
    mask[:, phi_bins:] = False
    return mask


def find_seeds(smoothed, cfg):
    """Kept seeds (row, phi) in raster order, and the seed cap and window cap flags."""
    mask = local_maxima(smoothed, cfg)
    seeds = []
    per_row = [0] * ROWS
    seed_cap = False
    window_cap = False
    for row, phi in zip(*np.nonzero(mask)):
        row, phi = int(row), int(phi)
        in_window = sum(per_row[max(0, row - 7):row + 1])
        over_total = len(seeds) >= SEEDS_MAX
        over_window = in_window >= SEED_WINDOW
        if over_total or over_window:
            seed_cap |= over_total
            window_cap |= over_window
            continue
        seeds.append((row, phi))
        per_row[row] += 1
    return seeds, seed_cap, window_cap


# ASSIGNMENT
def seed_window(seeds, pair):
    """IDs of the kept seeds in rows pair-3 to pair+4."""
    return [index for index, (row, _) in enumerate(seeds) if pair - 3 <= row <= pair + 4]


def assign(cells_of_word, pair, seeds, cfg):
    window = seed_window(seeds, pair)
    assert len(window) <= SEED_WINDOW
    ids = []
    for cell in cells_of_word:
        assert pair <= cell.row <= pair + 1
        best = -1
        best_distance = None
        for index in window:
            seed_row, seed_phi = seeds[index]
            drow = cell.row - seed_row
            dphi = cell.phi - seed_phi
            if abs(drow) > 3 or abs(dphi) > 3:
                continue
            distance = drow * drow + dphi * dphi
            if distance > cfg.r2[cell.layer]:
                continue
            if best_distance is None or distance < best_distance:
                best, best_distance = index, distance
        ids.append(best)
    return ids


def nearest_two(cell, window, seeds, cfg):
    """(distance, ID) of the two nearest candidates, nearest first, ties to the lower ID."""
    candidates = []
    for index in window:
        seed_row, seed_phi = seeds[index]
        drow = cell.row - seed_row
        dphi = cell.phi - seed_phi
        distance = drow * drow + dphi * dphi
        if abs(drow) <= 3 and abs(dphi) <= 3 and distance <= cfg.r2[cell.layer]:
            candidates.append((distance, index))
    return sorted(candidates)[:2]


def assign_parts(cells_of_word, pair, seeds, weights, cfg):
    """Parts of every cell, each a list of (ID, energy) of its member clusters.

    With split mode clear the list holds the nearest seed with the whole energy, or nothing. In
    split mode a cell with two candidates has s1's part first when s1 is a member, and s2's part.
    """
    window = seed_window(seeds, pair)
    assert len(window) <= SEED_WINDOW
    result = []
    for cell in cells_of_word:
        assert pair <= cell.row <= pair + 1
        nearest = nearest_two(cell, window, seeds, cfg)
        if not nearest:
            result.append([])
        elif len(nearest) == 1 or not cfg.split_mode:
            result.append([(nearest[0][1], cell.E)])
        else:
            (d1, s1), (d2, s2) = nearest
            d = split.difference(weights[s1], d1, weights[s2], d2, cfg.split_atten)
            e1, e2 = split.parts(cell.E, split.fraction(d))
            if e2 == 0:
                result.append([(s1, e1)])
            elif e1 == 0:
                result.append([(s2, e2)])
            else:
                result.append([(s1, e1), (s2, e2)])
    return result


def assign_eight(cells_of_word, pair, seeds, cfg):
    """The literal eight-candidate search, kept to check that it equals assign."""
    window = seed_window(seeds, pair)
    ids = []
    for cell in cells_of_word:
        candidates = []
        for index in window:
            seed_row, seed_phi = seeds[index]
            drow = cell.row - seed_row
            dphi = cell.phi - seed_phi
            distance = drow * drow + dphi * dphi
            if abs(drow) <= 3 and abs(dphi) <= 3 and distance <= cfg.r2[cell.layer]:
                candidates.append((distance, index))
        kept = sorted(candidates)[:8]
        ids.append(kept[0][1] if kept else -1)
    return ids


# ACCUMULATION
def accumulate(cells, ids, n_seeds):
    """Sums of every cluster of whole cells, one ID per cell and -1 for an unclustered cell."""
    return accumulate_parts(cells, [[(index, cell.E)] if index >= 0 else [] for cell, index in
                                    zip(cells, ids)], n_seeds)


def accumulate_parts(cells, parts, n_seeds):
    """Sums of every cluster from the parts of every cell (assign_parts)."""
    sums = [ClusterSums() for _ in range(n_seeds)]
    for cell, cell_parts in zip(cells, parts):
        for index, energy in cell_parts:
            add_part(sums[index], cell, energy, len(cell_parts) == 2)
    return sums


def add_part(total, cell, energy, shared):
    total.E += energy
    total.Ex += energy * cell.row
    total.Ex2 += energy * cell.row * cell.row
    total.Ey += energy * cell.phi
    total.Ey2 += energy * cell.phi * cell.phi
    total.El += energy * cell.layer
    total.El2 += energy * cell.layer * cell.layer
    if cell.region < 3:
        total.Er[cell.region] += energy
    if cell.timed:
        total.Et += energy
        total.Ett += energy * cell.toa
    if total.count == 0:
        total.first = total.last = cell.layer
    else:
        total.first = min(total.first, cell.layer)
        total.last = max(total.last, cell.layer)
    total.count += 1
    if shared:
        total.shared = min(total.shared + 1, split.SHARED_MAX)


# RELEASE AND STORAGE CAP
def close_cycles(tc_cycles):
    """close[x] for rows 0 to 63: the TC cycle at whose end the open row first exceeds x."""
    t_max = tc_cycles[-1].k if tc_cycles else 0
    close = [t_max] * ROWS
    for cycle in tc_cycles:
        for row in range(cycle.open_before, min(cycle.open_after, ROWS)):
            close[row] = min(close[row], cycle.k)
    return close


def release(tc_cycles, cfg=None, S=SEED_DELAY, Q=Q_CAP):
    """Stored flag, g, floor and releasable cycle of every word with cells; and the Q cap flag.

    tc_cycles holds every TC cycle 1 to T_max of the event, in order.
    """
    t_max = tc_cycles[-1].k if tc_cycles else 0
    close = close_cycles(tc_cycles)
    words = []
    release_row = -1
    q_cap = False
    for cycle in tc_cycles:
        if not cycle.cells:
            continue
        # Cells of words that were not stored still raise the release row of later words
        release_row = max([release_row] + [cell.row for cell in cycle.cells])
        limit_row = release_row + 5
        ready = (close[limit_row] if limit_row < ROWS else t_max) + S
        # A word whose releasable cycle equals k counts as releasable at k
        waiting = sum(1 for word in words if word.stored and word.ready > cycle.k)
        stored = waiting < Q
        q_cap |= not stored
        words.append(Word(cycle.k, cycle.pair, cycle.open_before, release_row, stored, ready,
                          list(cycle.cells)))
    return words, q_cap


@dataclass
class EventRelease:
    """Where every word of one event went, in absolute cycles."""
    cycles: list        # per word: release cycle, None when not stored or discarded
    discarded: list     # per word: stored and discarded by the deadline
    budgets: list       # per word: (t - E) + B(t) on its release cycle, or on the discard cycle
    first: int = None   # first release cycle r0, None when nothing was released
    discard: int = None  # cycle of the discard, None when every stored word was released
    last: int = None    # last cycle the FIFO gave to this or an earlier event
    handoff: int = None  # cycle of the last emulated hand-off, None without seeds or stored words
    deadline_start: int = None  # E, 9P - 2 + S cycles after word 0


def group_rows(seeds):
    """Row of the last seed of every group of four consecutive IDs."""
    count = len(seeds)
    return [seeds[min(GROUP_SIZE * i + GROUP_SIZE - 1, count - 1)][0]
            for i in range((count + GROUP_SIZE - 1) // GROUP_SIZE)]


def release_event(start, words, seeds, t_max, last=None, *, p, S=SEED_DELAY, K=DEADLINE):
    """Release and discard of one event's words behind the previous events' releases.

    last is the last cycle given to an earlier event, None when the FIFO has been idle since
    reset. Cycles are absolute, with word 0 of the event read on cycle start, and p is the P of
    the event's epoch.
    """
    tops = group_rows(seeds)
    groups = len(tops)
    partial = len(seeds) % GROUP_SIZE != 0
    final = start + t_max + S
    origin = start + 9 * p - 2 + S
    result = EventRelease([None] * len(words), [False] * len(words), [None] * len(words),
                          last=last, deadline_start=origin)
    stored = [index for index, word in enumerate(words) if word.stored]
    if not stored:
        return result

    floor = -1              # highest floor released before cycle now
    ended = None            # cycle on which the release ended
    handed = 0              # H(now)

    def closed(cycle):
        if ended is not None and cycle > ended:
            count = groups
        else:
            count = sum(1 for row in tops if row + 3 < floor)
        # A short last group waits for the final seed count
        return min(count, groups - 1) if partial and cycle < final else count

    def hand_off(cycle):
        nonlocal handed
        if handed < closed(cycle):
            handed += 1
            result.handoff = cycle

    now = start + words[stored[0]].ready
    if last is not None:
        now = max(now, last + 1)
    now = min(now, origin)
    position = 0
    while position < len(stored):
        index = stored[position]
        budget = now - origin + groups - handed
        # The deadline is tested on every cycle from E while a stored word waits
        if now >= origin and budget > K:
            result.discard = ended = now
            result.budgets[index] = budget
            for later in stored[position:]:
                result.discarded[later] = True
            last = now if last is None else max(last, now)
            break
        due = start + words[index].ready <= now and (last is None or now > last)
        if due:
            result.cycles[index] = now
            result.budgets[index] = budget
            if result.first is None:
                result.first = now
            last = now
            position += 1
        if result.first is not None:
            hand_off(now)
        if due:
            floor = max(floor, words[index].floor)
        now += 1
    else:
        ended = last

    # Every cluster closes when the release ends, and the hand-off runs on to the last group
    result.last = last
    while handed < groups:
        hand_off(now)
        now += 1
    return result


def release_events(events):
    """EventRelease of consecutive events sharing one FIFO.

    events: list of (start, words, seeds, t_max, p), with the words of release().
    """
    last = None
    result = []
    for start, words, seeds, t_max, p in events:
        released = release_event(start, words, seeds, t_max, last, p=p)
        last = released.last
        result.append(released)
    return result


def release_stream(events):
    """Release cycles of every word of consecutive events sharing one FIFO.

    events: list of (start, words, seeds, t_max, p). Returns one list per event with the absolute
    release cycle of each word, None when it was not stored or was discarded.
    """
    return [released.cycles for released in release_events(events)]


# WHOLE EVENT
@dataclass
class EventClusters:
    seeds: list
    seed_cap: bool
    window_cap: bool
    q_cap: bool
    words: list
    ids: list           # primary cluster ID per cell, in word order; -1 unclustered
    parts: list         # per cell, the (ID, energy) of each member cluster, primary first
    weights: list       # G of every kept seed
    cells: list         # every accepted cell, in word order
    sums: list
    unclustered: int
    total: int
    released: EventRelease = None


def cluster_event(tc_cycles, cfg, start=0, last=None):
    """Clusters of one event whose word 0 is read on cycle start, behind an earlier release that
    ended on cycle last (None when the FIFO is idle)."""
    # Cells of words that are not stored still fill the histogram
    cells = [cell for cycle in tc_cycles for cell in cycle.cells]
    smoothed = smooth(histogram(cells, cfg), cfg)
    seeds, seed_cap, window_cap = find_seeds(smoothed, cfg)
    weights = [split.seed_weight(int(smoothed[row, phi])) for row, phi in seeds]
    words, q_cap = release(tc_cycles, cfg)
    t_max = tc_cycles[-1].k if tc_cycles else 0
    released = release_event(start, words, seeds, t_max, last, p=cfg.p)
    q_cap |= released.discard is not None

    ordered = []
    parts = []
    for word, at in zip(words, released.cycles):
        ordered += word.cells
        if at is not None:
            parts += assign_parts(word.cells, word.pair, seeds, weights, cfg)
        else:
            parts += [[] for _ in word.cells]

    ids = [cell_parts[0][0] if cell_parts else -1 for cell_parts in parts]
    sums = accumulate_parts(ordered, parts, len(seeds))
    unclustered = sum(cell.E for cell, cell_parts in zip(ordered, parts) if not cell_parts)
    total = sum(cell.E for cell in ordered)
    return EventClusters(seeds, seed_cap, window_cap, q_cap, words, ids, parts, weights, ordered,
                         sums, unclustered, total, released)
