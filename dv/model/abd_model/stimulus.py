import json
import random
from dataclasses import dataclass, field

from . import chip, frontend, packet
from .cluster import Cell
from .config import ADDR_COMMIT, Config, LANES

ARRIVE_MIN = 2
ARRIVE_MAX = 28


@dataclass
class Content:
    cells: list = field(default_factory=list)
    towers: list = field(default_factory=list)      # (tower, partial energy) in send order
    toa_given: bool = False                         # the cells carry their own ToA
    held: dict = None                               # hold_rows placement: t, shuffle, fast


def make_cell(row, phi, layer, e, kind=0, toa=0):
    return Cell(0, row, phi, layer, kind, e, toa=toa)


def _active_lanes(cfg):
    """Active lanes that carry records: lanes 0 to 11 only in time mode."""
    mask = cfg.lane_mask & (0x0FFF if cfg.time_mode else 0xFFFF)
    return bin(mask).count("1")


# EVENT GENERATORS
def empty(rng, cfg, **_):
    return Content()


def sparse(rng, cfg, per_row=1, **_):
    cells = []
    for row in range(cfg.rows):
        for _ in range(per_row):
            cells.append(make_cell(row, rng.randrange(cfg.phi_bins), rng.randrange(47),
                                   rng.randint(1, 1023), rng.randrange(4)))
    return Content(cells)


def showers(rng, cfg, count=3, size=2, peak=1000, layers=4, **_):
    """Cells confined to a few columns over a few rows, energy falling off from the centre."""
    cells = []
    for _ in range(count):
        centre_row = rng.randrange(size, cfg.rows - size)
        centre_phi = rng.randrange(size, cfg.phi_bins - size)
        for drow in range(-size, size + 1):
            for dphi in range(-size, size + 1):
                energy = peak >> (abs(drow) + abs(dphi))
                if energy == 0:
                    continue
                for layer in rng.sample(range(47), layers):
                    cells.append(make_cell(centre_row + drow, centre_phi + dphi, layer,
                                           max(1, energy - rng.randrange(energy // 4 + 1)),
                                           rng.randrange(4)))
    return Content(cells)


def row_showers(rng, cfg, every=5, smallest=5, largest=40, **_):
    """A shower of smallest to largest cells in each of rows 0, every, 2 * every ..., spread over
    a few phi bins and layers, so the sender pads its way across the empty rows between them."""
    cells = []
    for row in range(0, cfg.rows, every):
        centre = rng.randrange(cfg.phi_bins)
        for _ in range(rng.randint(smallest, largest)):
            offset = rng.randint(-3, 3)
            phi = min(cfg.phi_bins - 1, max(0, centre + offset))
            cells.append(make_cell(row, phi, rng.randrange(47), max(1, 800 >> abs(offset)),
                                   rng.randrange(4)))
    return Content(cells)


def full(rng, cfg, tower_words=0, **_):
    """Every slot of every active lane carries a cell on every TC cycle."""
    lanes = _active_lanes(cfg)
    cycles = 9 * cfg.p - 2 - tower_words
    total = cycles * 2 * lanes
    rows = min(cfg.rows, cycles)
    cells = []
    for index in range(total):
        row = index * rows // total
        cells.append(make_cell(row, rng.randrange(cfg.phi_bins), rng.randrange(47),
                               rng.randint(1, 1023), rng.randrange(4)))
    return Content(cells)


def dense_last_rows(rng, cfg, first_row=None, rows=8, **_):
    """Every slot filled from first_row on, in a band of rows, so the word FIFO hits the Q cap.

    The band is the last rows of the geometry by default, which needs P of 12 or more to
    reach the cap; a band starting at row 0 reaches it at P = 6.
    """
    lanes = _active_lanes(cfg)
    first_row = cfg.rows - rows if first_row is None else first_row
    cycles = 9 * cfg.p - 2 - (first_row + 1) // 2 - 1
    cells = []
    total = cycles * 2 * lanes
    for index in range(total):
        cells.append(make_cell(first_row + index * rows // total, rng.randrange(cfg.phi_bins),
                               rng.randrange(47), rng.randint(1, 1023)))
    return Content(cells)


def band(rng, cfg, per_row=32, first=0, last=None, **_):
    """per_row cells in every row from first to last (the last row of the geometry by default)."""
    last = cfg.rows - 1 if last is None else last
    return Content([make_cell(row, rng.randrange(cfg.phi_bins), rng.randrange(47),
                              rng.randint(1, 1023), rng.randrange(4))
                    for row in range(first, last + 1) for _ in range(per_row)])


def _random_rows(rng, cfg, count, first, height):
    return [make_cell(first + rng.randrange(height), rng.randrange(cfg.phi_bins),
                      rng.randrange(47), rng.randint(1, 1023), rng.randrange(4))
            for _ in range(count)]


def crowded(rng, cfg, fill=(0.6, 0.95), rows=(2, 12), above=0.05, above_rows=6, t=(68, 70),
            spread=0.5, shuffle=0.5, **_):
    """A band of consecutive rows that fills most of the packet, and a few cells in the rows
    above it, so that the rows stay open until the TC end and the Q cap is reached.

    fill is the share of the record slots that the cells take on the words left after the
    padding that reaches the band's first row, and rows the height of the band, each drawn from
    its range. above is the share of the cells in the above_rows rows above the band. spread is
    the chance that hold_rows spreads the cells over a TC section of t words, drawn from its
    range, rather than sending them at the full rate, and shuffle the chance that the records
    of each word go to random lanes and slots. An event neither spread nor shuffled is placed
    by the reference sender.
    """
    lanes = _active_lanes(cfg)
    words = min(rng.randint(*t), 9 * cfg.p - 2)
    height = rng.randint(*rows)
    first = rng.randrange(cfg.rows - height - above_rows + 1)
    count = int(round(rng.uniform(*fill) * (words - (first + 1) // 2 - 2) * 2 * lanes))
    upper = int(round(above * count))
    cells = _random_rows(rng, cfg, count - upper, first, height)
    cells += _random_rows(rng, cfg, upper, first + height, above_rows)
    held = {"t": words if rng.random() < spread else None, "shuffle": rng.random() < shuffle}
    return Content(sorted(cells, key=lambda cell: cell.row),
                   held=held if held["t"] or held["shuffle"] else None)


def worst(rng, cfg, first=0, height=4, fill=0.9, maxima=12, step=2, per_row=16, shuffle=False,
          **_):
    """The latency worst case at T_max = 9P - 2: the Q cap with 40 words waiting at the TC end,
    and seeds past both caps, most of which close only at the event end.

    A band of height rows from first takes a fill share of the record slots on the words that
    the rest leaves, spread so that its words wait for rows that stay open. The last words
    cross maxima rows at the full rate, every step rows from three above the band, each with
    per_row isolated maxima staggered in phi from row to row, which pass the window cap of 32
    seeds in 8 rows. They close the band's rows only in the last words, so its words still
    wait at the TC end, and they are past the Q cap, so no stored word passes their seeds.
    """
    lanes = _active_lanes(cfg)
    words = 9 * cfg.p - 2
    top = first + height
    spacing = cfg.phi_bins // per_row
    cells = []
    for index in range(maxima):
        cells += _maxima([top + 3 + step * index], per_row, spacing, rng,
                         offset=index % 2 * (spacing // 2))
    band_words = words - _words_needed(cells, 2 * lanes, top - 1) - (first + 1) // 2 - 2
    cells += _random_rows(rng, cfg, int(round(fill * band_words * 2 * lanes)), first, height)
    return Content(sorted(cells, key=lambda cell: cell.row),
                   held={"t": words, "shuffle": shuffle, "fast": top + 3})


def _maxima(rows, per_row, spacing, rng, energy=600, offset=0):
    cells = []
    for row in rows:
        for index in range(per_row):
            cells.append(make_cell(row, offset + index * spacing, rng.randrange(47), energy))
    return cells


def many_maxima(rng, cfg, **_):
    """256 isolated maxima, 32 in every 8 rows, so the 128 seed cap applies."""
    return Content(_maxima(range(0, 64, 4), 16, 12, rng))


def window_overflow(rng, cfg, **_):
    """40 maxima in rows 10 and 13, so the 32-in-8-rows cap applies."""
    return Content(_maxima((10, 13), 20, 9, rng))


def seed_rows(rng, cfg, first=4, **_):
    """32 seeds in each of rows s, s+8, s+16 and s+24, with cells around them."""
    cells = _maxima((first, first + 8, first + 16, first + 24), 32, 6, rng)
    for row in (first, first + 8, first + 16, first + 24):
        for index in range(32):
            for drow, dphi in ((1, 0), (-1, 1), (2, -1), (3, 0)):
                cells.append(make_cell(row + drow, index * 6 + 2 + dphi, rng.randrange(47),
                                       rng.randint(1, 40)))
    return Content([cell for cell in cells if 0 <= cell.phi < cfg.phi_bins and cell.row < cfg.rows])


def held_rows(rng, cfg, filler=1344, seed_rows=(8, 16), **_):
    """32 maxima in row 0, then row 1 cells enough to reach the Q cap, then 32 maxima in each seed row.

    The open row stays at 1 while the stored words arrive and passes row 6 only three TC cycles
    before the cells of the first seed row, so the stored words are released late, their floors
    never close a cluster, and every cluster closes at the release end.
    """
    cells = _maxima((0,), 32, 6, rng, energy=1000)
    cells += [make_cell(1, 6 * (index % 32) + 3, rng.randrange(47), 1) for index in range(filler)]
    cells += _maxima(seed_rows, 32, 6, rng)
    return Content([cell for cell in cells if cell.phi < cfg.phi_bins and cell.row < cfg.rows])


def equidistant(rng, cfg, **_):
    """Cells at equal squared distance from two seeds, in phi and in row."""
    cells = [make_cell(20, 50, 3, 900), make_cell(20, 54, 3, 900), make_cell(20, 52, 3, 2)]
    cells += [make_cell(30, 100, 5, 900), make_cell(34, 100, 5, 900), make_cell(32, 100, 5, 2)]
    cells += [make_cell(40, 10, 7, 900), make_cell(42, 12, 7, 900), make_cell(41, 11, 7, 1)]
    return Content(cells)


OVERLAP_SEPARATIONS = ([2, 2], [0, 3], [3, 0], [1, 3], [3, 2], [2, 3])


def _overlap_shower(cells, row, phi, peak, rng, cfg, jitter=True, layers=3, size=2, falloff=3):
    for drow in range(-size, size + 1):
        for dphi in range(-size, size + 1):
            energy = peak >> (falloff * (abs(drow) + abs(dphi)))
            if energy == 0 or not (0 <= row + drow < cfg.rows and 0 <= phi + dphi < cfg.phi_bins):
                continue
            for layer in rng.sample(range(47), layers):
                if jitter:
                    energy_drawn = max(1, energy - rng.randrange(energy // 4 + 1))
                else:
                    energy_drawn = energy
                cells.append(make_cell(row + drow, phi + dphi, layer, energy_drawn))


def overlap(rng, cfg, separation=None, ratio=0.5, peak=800, falloff=3, equidistant=False, **_):
    """Pairs of overlapping showers, so that the cells between two seeds lie within reach of both
    at the default R2 of 8 and are shared in split mode.

    Each pair has its peaks separation = [rows, phi bins] apart (rows 0 to 3), the second peak
    ratio times the first, and the energy falling by a factor 2^falloff per step from each peak
    over a 5 x 5 patch of three layers. separation is one pair or a list of them, each placed
    in its own band of 9 rows while the geometry has room. With equidistant, one more pair of
    equal showers 4 phi bins apart, without the energy jitter so that their seeds have equal
    smoothed values, gets a cell of raw energy 101 in the bin midway between the peaks.
    """
    if separation is None:
        separation = OVERLAP_SEPARATIONS
    elif separation and isinstance(separation[0], int):
        separation = [separation]
    pairs = [(list(pair), ratio, True) for pair in separation]
    if equidistant:
        pairs.append(([0, 4], 1, False))
    cells = []
    for band, (pair, pair_ratio, jitter) in enumerate(pairs):
        drow, dphi = pair
        row = 9 * band + 3
        if row + drow + 2 >= cfg.rows:
            break
        phi = rng.randrange(3 + max(0, -dphi), max(4 + max(0, -dphi),
                                                   cfg.phi_bins - 3 - max(0, dphi)))
        second = max(1, int(round(peak * pair_ratio)))
        _overlap_shower(cells, row, phi, peak, rng, cfg, jitter, falloff=falloff)
        _overlap_shower(cells, row + drow, phi + dphi, second, rng, cfg, jitter, falloff=falloff)
        if not jitter:
            cells.append(make_cell(row + drow // 2, phi + dphi // 2, 0, 101))
    return Content(cells)


def tower_section(rng, cfg, count=100, fifth=True, per_row=1, partials=4, **_):
    """Tower partials, one to partials per tower, and a fifth on one tower."""
    lanes = [lane for lane in range(LANES) if cfg.lane_mask >> lane & 1]
    towers = []
    chosen = [tower for tower in rng.sample(range(2048), count) if tower % 16 in lanes]
    for tower in chosen:
        for _ in range(rng.randint(1, partials)):
            towers.append((tower, rng.randrange(65536)))
    if fifth and chosen:
        for _ in range(5):
            towers.append((chosen[0], rng.randrange(65536)))
    content = sparse(rng, cfg, per_row)
    content.towers = towers
    return content


def listed(rng, cfg, cells=(), **_):
    """Cells given as [row, phi, layer, raw energy, type], with an optional sixth item, the ToA."""
    return Content([make_cell(*cell[:4], kind=cell[4], toa=cell[5] if len(cell) > 5 else 0)
                    for cell in cells], toa_given=any(len(cell) > 5 for cell in cells))


def mixed(rng, cfg, **_):
    content = showers(rng, cfg, count=rng.randint(1, 6))
    content.cells += sparse(rng, cfg).cells
    return content


GENERATORS = {
    "empty": empty,
    "sparse": sparse,
    "showers": showers,
    "row_showers": row_showers,
    "full": full,
    "dense_last_rows": dense_last_rows,
    "many_maxima": many_maxima,
    "window_overflow": window_overflow,
    "seed_rows": seed_rows,
    "held_rows": held_rows,
    "equidistant": equidistant,
    "overlap": overlap,
    "towers": tower_section,
    "mixed": mixed,
    "listed": listed,
    "band": band,
    "crowded": crowded,
    "worst": worst,
}


def make_event(spec, cfg):
    spec = dict(spec)
    kind = spec.pop("kind")
    seed = spec.pop("seed", 1)
    toa = spec.pop("toa", None)
    content = GENERATORS[kind](random.Random(seed), cfg, **spec)
    if cfg.time_mode and not content.toa_given:
        draw_toa(content.cells, seed, toa)
    return content


def draw_toa(cells, seed, toa=None):
    """ToA of every cell in order: a fixed value, or drawn uniformly over [low, high] (0 to 1023
    by default) from its own generator, so the cells and their placement are those of the same
    event with time mode clear."""
    rng = random.Random("toa %d" % seed)
    low, high = (0, 1023) if toa is None else (toa, toa) if isinstance(toa, int) else toa
    for cell in cells:
        cell.toa = rng.randint(low, high)


# TRANSACTIONS
@dataclass
class Transaction:
    """One event's packet on every lane, before the words are formed."""
    index: int
    start: int                      # T(b), the read cycle of word 0
    p: int
    bunch: int
    tc: list                        # per lane, T pairs of (slot 0, slot 1) records
    towers: list                    # (tower, partial energy) in send order


@dataclass
class FastControl:
    first: int                      # cycle of the first slot
    lock: int                       # cycle of the locking slot
    orbits: list                    # orbit lengths in crossings from the lock, the last repeating
    bc0: dict = field(default_factory=dict)         # crossing -> BC0 flag that replaces the default
    extra: list = field(default_factory=list)       # (crossing, offset, bc0, l1a, resync)
    drop: list = field(default_factory=list)        # (crossing, offset)
    l1a: dict = field(default_factory=dict)
    resync: list = field(default_factory=list)


def transaction(index, event, sent, towers):
    tc = []
    for lane in range(LANES):
        if lane in sent.time_words:
            tc.append([(value & 0xFFFFFFFF, value >> 32) for value in sent.time_words[lane]])
            continue
        pairs = []
        for k in range(sent.tc_counts[lane]):
            pairs.append(sent.cycles[k].get(lane, (packet.padding_record(0),
                                                   packet.padding_record(0))))
        tc.append(pairs)
    return Transaction(index, event.start, event.p, event.bunch, tc, list(towers))


def form_lane(txn, lane):
    """The 9P words that the lane carries for a transaction."""
    tc_words = [packet.word(slot0, slot1) for slot0, slot1 in txn.tc[lane]]
    slots = [[], []]
    for tower, energy in txn.towers:
        if tower % 16 == lane:
            slots[(tower // 16) % 2].append(packet.tower_record(tower, energy))
    length = max(len(slots[0]), len(slots[1]))
    tower_words = [packet.word(slots[0][i] if i < len(slots[0]) else 0,
                               slots[1][i] if i < len(slots[1]) else 0) for i in range(length)]
    return packet.packet(txn.p, txn.bunch, tc_words, tower_words)


def l1a_settings(case):
    """The "l1a" key with its defaults; listed "fc" L1As form the list when the key is absent."""
    listed = [item["crossing"] for item in case.get("fc", [])
              if item.get("l1a") and not item.get("offset") and not item.get("drop")]
    settings = {"mode": "list", "crossings": listed, "rate_khz": 750, "seed": 1,
                "obey_throttle": False, "delay": 2, "first": 0, "last": None}
    given = case.get("l1a", {})
    if given.get("mode") == "poisson":
        settings["obey_throttle"] = True
    settings.update(given)
    return settings


def rdo_ready_settings(case):
    settings = {"mode": "random", "seed": 1, "duty": 0.6}
    settings.update(case.get("rdo_ready", {}))
    return settings


# SCENARIO
@dataclass
class Scenario:
    stimulus: chip.Stimulus
    lock_cycle: int
    contents: list
    skew: list
    transactions: list = field(default_factory=list)
    faults: list = field(default_factory=list)      # lane faults that the testbench applies
    first_read: int = 0
    fast_control: FastControl = None
    rdo_ready: dict = field(default_factory=dict)
    redraws: list = field(default_factory=list)     # (spec, seed taken) of events drawn again


def _apb_writes(apb, cycle, writes):
    for addr, data in writes:
        apb.append((cycle, addr, data))
        cycle += 32
    apb.append((cycle, ADDR_COMMIT, 1))
    return cycle + 32


def _schedule(cycles, fc, apb):
    return chip.run(chip.Stimulus(cycles, dict(fc), [dict() for _ in range(LANES)], list(apb)))


def build(case, plan=None):
    """Stimulus from a case description (see the README for the keys).

    plan holds the skews and faults that a directed test sets in the testbench itself. The
    model sees them, but they are not written for the testbench, which applies them again.
    """
    plan = plan or {}
    cfg = Config.from_dict(case.get("config", {}))
    apb = []
    cycle = 16
    if cfg.writes_from():
        cycle = _apb_writes(apb, cycle, cfg.writes_from())
    fc_start = cycle + 64
    lock_cycle = fc_start + 9 * 4

    shadow = cfg
    for change in case.get("changes", []):
        new = shadow.copy()
        new.update(change["config"])
        new.check()
        _apb_writes(apb, lock_cycle + 9 * change["crossing"] + 4, new.writes_from(shadow))
        shadow = new

    crossings = case.get("crossings", 200)
    cycles = lock_cycle + 9 * crossings + 9 * 2 * 24 + 128 + 32
    fc = {fc_start + 9 * index: (0, 0, 0) for index in range((cycles - fc_start + 8) // 9)}
    fc[lock_cycle] = (1, 0, 0)
    schedule = _schedule(cycles, fc, apb)
    orbit_starts = [lock_cycle]
    for _, start, _, _ in schedule.orbits:
        fc[start] = (1, 0, 0)
        if start != lock_cycle:
            orbit_starts.append(start)
    lengths = [(later - earlier) // 9 for earlier, later in zip(orbit_starts, orbit_starts[1:])]
    fast_control = FastControl(fc_start, lock_cycle, lengths + [schedule.orbit_length])
    for item in case.get("fc", []):
        at = lock_cycle + 9 * item["crossing"] + item.get("offset", 0)
        offset = item.get("offset", 0)
        if item.get("drop"):
            fc.pop(at, None)
            fast_control.drop.append((item["crossing"], offset))
        else:
            fc[at] = (item.get("bc0", 0), item.get("l1a", 0), item.get("resync", 0))
            if offset:
                fast_control.extra.append((item["crossing"], offset, item.get("bc0", 0),
                                           item.get("l1a", 0), item.get("resync", 0)))
            else:
                fast_control.bc0[item["crossing"]] = item.get("bc0", 0)
                if item.get("resync"):
                    fast_control.resync.append(item["crossing"])
    fast_control.l1a = l1a_settings(case)
    fast_control.resync = sorted(set(fast_control.resync + case.get("resync", [])))

    # L1As and RESYNCs of a list reach the model too; Poisson L1As depend on throttle and are
    # read back from the testbench's own log by the readout check
    for crossing in fast_control.resync:
        at = lock_cycle + 9 * crossing
        if at in fc:
            fc[at] = (fc[at][0], fc[at][1], 1)
    if fast_control.l1a["mode"] == "list":
        for crossing in fast_control.l1a["crossings"]:
            at = lock_cycle + 9 * crossing
            if at in fc:
                fc[at] = (fc[at][0], 1, fc[at][2])

    rng = random.Random(case.get("skew_seed", 7))
    skew = case.get("skew") or [rng.randint(ARRIVE_MIN, ARRIVE_MAX) for _ in range(LANES)]
    model_skew = list(skew)
    for lane, value in plan.get("skew", {}).items():
        model_skew[lane] = value
    # Time word faults change the packets themselves, so the testbench sees them in packets.txt
    faults = [fault for fault in case.get("faults", []) if fault["kind"] not in TIME_FAULTS]
    time_faults = [fault for fault in case.get("faults", []) if fault["kind"] in TIME_FAULTS]
    model_faults = faults + list(plan.get("faults", []))

    # Packets of every slot; slots past the listed events carry empty events
    specs = case.get("events", [])
    redraws = []
    streams = [dict() for _ in range(LANES)]
    delays = [dict() for _ in range(LANES)]
    missing = [set() for _ in range(LANES)]
    contents = []
    transactions = []
    placed = {}
    for index, event in enumerate(schedule.events):
        if specs and case.get("repeat"):
            spec = specs[index % len(specs)]
        else:
            spec = specs[index] if index < len(specs) else {"kind": "empty"}

        # A spec under one configuration always gives the same cells and placement, and only
        # the header depends on the bunch, so repeated events are generated and checked once
        key = (json.dumps(spec, sort_keys=True), id(event.cfg))
        if key not in placed:
            placed[key] = _place_event(spec, event, case.get("fit_redraws", 0), redraws)
        content, sent = placed[key]
        contents.append(content)
        txn = transaction(index, event, sent, content.towers)
        _apply_time_faults(time_faults, txn)
        transactions.append(txn)
        for lane in range(LANES):
            words = form_lane(txn, lane)
            _apply_word_faults(model_faults, index, lane, words)
            for j, value in enumerate(words):
                streams[lane][event.start + j] = value
            _stream_faults(model_faults, index, lane, event, delays[lane], missing[lane])

    stimulus = chip.Stimulus(cycles, fc, [dict() for _ in range(LANES)], apb)
    first_read = fc_start
    for lane in range(LANES):
        for read in range(first_read, cycles + ARRIVE_MAX):
            if read in missing[lane]:
                continue
            arrival = read - model_skew[lane] + delays[lane].get(read, 0)
            if arrival < cycles:
                stimulus.lanes[lane][arrival] = streams[lane].get(read, 0)
    return Scenario(stimulus, lock_cycle, contents, skew, transactions, faults, first_read,
                    fast_control, rdo_ready_settings(case), redraws)


def _place_event(spec, event, limit, redraws):
    """Content and packets of one spec under the event's configuration.

    A draw that does not fit its packets is not a legal event, so with fit_redraws set it is
    drawn again from the next seed of a chain, at most that many times. redraws receives
    (spec, seed taken) for each spec that needed it. With the spec key truncate, the cells that
    do not fit are left out instead (see _send_prefix).
    """
    drawn = dict(spec)
    for attempt in range(limit + 1):
        content = make_event(drawn, event.cfg)
        try:
            sent = _send(content, drawn, event)
        except packet.FitError:
            if attempt == limit:
                raise
            drawn["seed"] = random.Random("redraw %d" % drawn.get("seed", 1)).randrange(1, 1 << 31)
            continue
        if attempt:
            redraws.append((spec, drawn["seed"]))
        return content, sent


def _send(content, spec, event):
    if content.held is not None:
        return _send_held(content, event, spec.get("seed", 1))
    if spec.get("truncate"):
        return _send_prefix(content, spec, event)
    return packet.send_event(content.cells, event.p, event.bunch, event.cfg.lane_mask,
                             content.towers, spec.get("tc_counts"), event.cfg)


def _send_prefix(content, spec, event):
    """Sends the longest row-ordered prefix of the cells that the reference sender fits in the
    packets with the spec's tc_counts, and keeps only those cells in the content."""
    cells = sorted(content.cells, key=lambda cell: cell.row)

    def attempt(count):
        return packet.send_event(cells[:count], event.p, event.bunch, event.cfg.lane_mask,
                                 content.towers, spec.get("tc_counts"), event.cfg)

    try:
        return attempt(len(cells))
    except packet.FitError:
        pass
    fits, fails = 0, len(cells)
    while fails - fits > 1:
        middle = (fits + fails) // 2
        try:
            attempt(middle)
            fits = middle
        except packet.FitError:
            fails = middle
    content.cells = cells[:fits]
    return attempt(fits)


# HELD PLACEMENT
def hold_rows(cells, voters, t, rng=None, fast=64, limit=None):
    """TC words 1 to t for the cells in row order, each {lane: (record 0, record 1)}. With t
    None every cell goes at the full rate and the section ends with the last cell, at most
    limit words.

    The cells below row fast are spread evenly over the words that the cells from row fast on
    leave, as far as the words that the rows still need at two rows a word allow, so the last
    of them go on the last word before those. Cells from row fast on follow at the full rate.
    Padding takes the row of the word's last cell, so a row closes only once its cells are sent
    and the rows above the last cells stay open until word t. A gap in the rows is crossed with
    padding in the upper row of the pair.

    With rng the records of each word, padding included, are dealt to random lanes and slots.
    A row can then close a word later than its cells allow, so one word is kept to spare and
    the last cells may go a word early.
    """
    remaining = sorted(cells, key=lambda cell: cell.row)
    slots = 2 * len(voters)
    after = _words_needed([cell for cell in remaining if cell.row >= fast], slots, fast - 4)
    open_row = 0
    cycles = []
    for k in range(1, (t or limit) + 1):
        if t is None and not remaining:
            break
        pair = open_row
        taken = 0
        if remaining:
            pair = open_row if remaining[0].row == open_row else open_row + 1
            quota = min(slots, len(remaining))
            spread = sum(1 for cell in remaining if cell.row < fast) if t else 0
            left = (t or 0) - k + 1 - after
            spare = 0 if rng is None else 1
            if spread and left > 0 and _words_needed(remaining, slots, open_row) + spare <= t - k:
                quota = min(quota, -(-spread // left))
            while taken < quota and remaining[taken].row <= pair + 1:
                taken += 1
        flat = [packet.tc_record(cell.layer, cell.row, cell.phi, cell.type, cell.e)
                for cell in remaining[:taken]]
        pad_row = min(remaining[taken - 1].row if taken else pair + 1 if remaining else pair, 63)
        del remaining[:taken]
        flat += [packet.padding_record(pad_row)] * (slots - len(flat))
        if rng is not None:
            rng.shuffle(flat)
        records = {lane: (flat[2 * index], flat[2 * index + 1])
                   for index, lane in enumerate(voters)}
        step = frontend.vote(open_row, records)
        if step.disagree or any(not all(flags) for flags in step.accepted.values()):
            raise packet.SenderError("the vote rejects a record of word %d" % k)
        open_row = step.open_after
        if remaining and remaining[0].row < open_row:
            raise packet.SenderError("word %d closes row %d before its cells"
                                     % (k, remaining[0].row))
        cycles.append(records)
    if remaining:
        raise packet.FitError("%d cells left after word %d" % (len(remaining), len(cycles)))
    return cycles


def _words_needed(cells, slots, open_row=0):
    """Words that the cells in row order need at the most per word, two rows a word, with a
    gap in the rows crossed two rows a word."""
    counts = {}
    for cell in cells:
        counts[cell.row] = counts.get(cell.row, 0) + 1
    rows = sorted(counts)
    words = 0
    while rows:
        if rows[0] > open_row + 2:
            words += (rows[0] - open_row - 1) // 2
        words += 1
        room = slots
        pair = rows[0]
        while rows and rows[0] <= pair + 1 and room:
            taken = min(room, counts[rows[0]])
            counts[rows[0]] -= taken
            room -= taken
            open_row = rows[0]
            if counts[rows[0]] == 0:
                rows.pop(0)
    return words


def _send_held(content, event, seed):
    """The packets of an event placed by hold_rows, checked as the reference sender checks its
    own: every record lane of the mask carries the same T, and the chip must accept every
    cell."""
    cfg = event.cfg
    if cfg.time_mode or content.towers:
        raise packet.SenderError("the held placement sends cells alone, with time mode clear")
    voters = [lane for lane in range(LANES) if cfg.lane_mask >> lane & 1]
    rng = random.Random("shuffle %d" % seed) if content.held.get("shuffle") else None
    cycles = hold_rows(content.cells, voters, content.held["t"], rng,
                       content.held.get("fast", 64), 9 * event.p - 2)
    counts = [len(cycles) if lane in voters else 0 for lane in range(LANES)]
    lanes = [packet.packet(event.p, event.bunch,
                           [packet.word(*cycles[k][lane]) for k in range(counts[lane])], [])
             for lane in range(LANES)]
    packet.accepted_whole(lanes, event.p, event.bunch, cfg.lane_mask, cfg, content.cells)
    return packet.SentEvent(lanes, counts, [0] * LANES, cycles)


TIME_FAULTS = ("toa_word", "time_short")


def _apply_time_faults(faults, txn):
    """toa_word flips the bits (default 1 << 60, the word index) of TC word j (1 to T) of a
    lane; time_short cuts the lane's TC section to word j, so its towers move up."""
    for fault in faults:
        if fault["event"] != txn.index:
            continue
        pairs = txn.tc[fault["lane"]]
        if fault["kind"] == "toa_word":
            slot0, slot1 = pairs[fault["word"] - 1]
            value = packet.word(slot0, slot1) ^ fault.get("bits", 1 << 60)
            pairs[fault["word"] - 1] = (value & 0xFFFFFFFF, value >> 32)
        else:
            del pairs[fault["word"]:]


BC0_LOOKALIKE = 0xD5 << 56 | 1 << 55


def _apply_word_faults(faults, index, lane, words):
    for fault in faults:
        if fault["event"] != index or fault["lane"] != lane:
            continue
        kind = fault["kind"]
        if kind == "crc":
            words[-1] ^= 1
        elif kind == "skip":
            # Word j is lost and the rest of the packet moves up; a filler word keeps the
            # next packet on time
            del words[fault["word"]]
            words.append(0)
        elif kind == "header":
            words[0] ^= 1 << 60
        # A bad tag or length keeps the marker and BC0 flag, so a hunting lane takes the header.
        # The tag fault's word is the bit of the crossing tag that it flips.
        elif kind == "tag":
            words[0] ^= 1 << (36 + fault.get("word", 0))
        elif kind == "length":
            words[0] |= 0xFF << 8
        # A word with the header marker and BC0 flag that is not a header
        elif kind == "bc0word":
            words[fault["word"]] = BC0_LOOKALIKE
        elif kind == "garbage":
            # Records of row 63 from this word on, outside the pair of a low-row event
            for j in range(fault["word"], min(len(words) - 1, fault["word"] + 8)):
                words[j] = packet.word(packet.tc_record(1, 63, 5, 0, 100),
                                       packet.tc_record(1, 63, 6, 0, 100))
            words[-1] = packet.crc32(words[:-1])


def _stream_faults(faults, index, lane, event, delays, missing):
    """Arrival delays and lost words of one lane's packet, by read cycle.

    A late fault delays the words from word j on by the given cycles and does not send the
    last ones of the packet, so the next packet is on time again. A slip is a late fault of
    one cycle, which leaves s_lane_valid low for one cycle at word j. A link outage loses its
    words.
    """
    for fault in faults:
        if fault["event"] != index or fault["lane"] != lane:
            continue
        at = event.start + fault.get("word", 0)
        end = event.start + 9 * event.p - 1
        if fault["kind"] in ("slip", "late"):
            delay = 1 if fault["kind"] == "slip" else fault.get("cycles", 1)
            for read in range(at, end - delay + 1):
                delays[read] = delay
            missing.update(range(end - delay + 1, end + 1))
        elif fault["kind"] == "down":
            missing.update(range(at, at + fault.get("cycles", 1)))
