import json
import math
import os
import random
import sys
import tempfile
import traceback
import zlib

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))

from abd_model import (chip, cluster, config, frontend, output, packet, props,  # noqa: E402
                       readout, readout_check, run, split, stimulus)
from abd_model.config import Config, ADDR_LAYER, ADDR_ROW, ADDR_TM_PERIOD  # noqa: E402

CHECKS = []


def check(function):
    CHECKS.append(function)
    return function


def random_cells(rng, count, cfg):
    return [stimulus.make_cell(rng.randrange(cfg.rows), rng.randrange(cfg.phi_bins),
                               rng.randrange(47), rng.randint(1, 1023), rng.randrange(4))
            for _ in range(count)]


def through_model(cells, cfg, towers=(), bunch=6):
    sent = packet.send_event(cells, cfg.p, bunch, cfg.lane_mask, towers, None, cfg)
    result = frontend.process_event(sent.lanes, cfg.p, bunch, cfg.lane_mask, cfg=cfg)
    return sent, result, cluster.cluster_event(result.tc_cycles, cfg)


def weighted(cells, cfg):
    return sum(frontend.calibrate(stimulus.make_cell(c.row, c.phi, c.layer, c.e, c.type),
                                  cfg).E for c in cells)


def event_invariants(cells, cfg, result, clusters):
    assert result.flags & frontend.FLAGS_LANE_FAULTS == 0, hex(result.flags)
    assert len(result.cells) == len(cells)
    assert clusters.total == weighted(cells, cfg) == result.total
    assert sum(s.E for s in clusters.sums) + clusters.unclustered == clusters.total
    assert len(clusters.ids) == len(clusters.cells)
    assert sum(s.count for s in clusters.sums) == sum(1 for i in clusters.ids if i >= 0)
    assert all(-1 <= i < len(clusters.seeds) for i in clusters.ids)
    selection = output.select(clusters.sums, cfg)
    header = output.FrameHeader(0, cfg.p, 6, 0, selection.n, 0, 0, len(clusters.seeds),
                                selection.eligible, len(selection.sent), clusters.total,
                                clusters.unclustered, selection.not_sent, 0xFFFF, 0)
    words = output.frame_words(header, selection, clusters.sums, cfg)
    parsed = output.parse_header(words[0])
    sent_energy = sum(output.parse_record(w)["E"] for w in words[1:] if w)
    assert sent_energy + parsed.not_sent + parsed.unclustered == parsed.total
    return selection


# RANDOM EVENTS THROUGH SENDER, FRONT END AND CLUSTERING
@check
def random_events():
    rng = random.Random(101)
    for trial in range(240):
        p = rng.choice((6, 6, 9, 12, 24))
        values = {"p": p, "lane_mask": rng.choice((0xFFFF, 0xFFFF, 0x7FFF, 0x00FF, 0x8421)),
                  "seed_threshold": rng.choice((16, 64, 300)),
                  "out_threshold": rng.choice((0, 500))}
        cfg = Config.from_dict(values)
        lanes = bin(cfg.lane_mask).count("1")
        kind = rng.choice(("random", "random", "showers", "sparse", "full"))
        if kind == "random":
            cells = random_cells(rng, rng.randint(0, lanes * (9 * p - 2)), cfg)
        else:
            cells = stimulus.make_event({"kind": kind, "seed": trial}, cfg).cells
        # Halve what does not fit in the packet, few lanes being the usual reason
        while True:
            try:
                _, result, clusters = through_model(cells, cfg)
                break
            except packet.SenderError:
                cells = cells[:len(cells) // 2]
        event_invariants(cells, cfg, result, clusters)
        assert cluster.assign_eight is not None
        for word in clusters.words:
            if word.stored:
                assert cluster.assign(word.cells, word.pair, clusters.seeds, cfg) == \
                    cluster.assign_eight(word.cells, word.pair, clusters.seeds, cfg)


@check
def full_occupancy_has_no_padding():
    for p in (6, 12, 24):
        cfg = Config.from_dict({"p": p})
        cells = stimulus.make_event({"kind": "full", "seed": p}, cfg).cells
        sent, result, clusters = through_model(cells, cfg)
        assert sent.tc_counts[0] == 9 * p - 2
        for records in sent.cycles:
            assert all(r & 0x3FF for pair in records.values() for r in pair)
        event_invariants(cells, cfg, result, clusters)


# LANES LOST TO THE CHIP
def vote_plan_tc(cells, lanes_at, t_max, p, placement=None):
    """The earlier sender, which took its open row from the chip's vote over all of its lanes."""
    remaining = sorted(cells, key=lambda cell: cell.row)
    open_row = 0
    cycles = []
    k = 0
    while t_max is None and remaining or t_max is not None and k < t_max:
        k += 1
        if k > 9 * p - 2:
            raise packet.FitError("cells do not fit in the TC section")
        lanes = lanes_at(k)
        records = {}
        if lanes:
            chosen = []
            pad_row = min(open_row + 2, 63)
            if remaining:
                pair = open_row if remaining[0].row == open_row else open_row + 1
                taken = 0
                while (taken < 2 * len(lanes) and taken < len(remaining)
                       and remaining[taken].row <= pair + 1):
                    taken += 1
                chosen = remaining[:taken]
                del remaining[:taken]
                pad_row = min(pair + 1, 63)
            flat = [packet.tc_record(c.layer, c.row, c.phi, c.type, c.e) for c in chosen]
            flat += [packet.padding_record(pad_row)] * (2 * len(lanes) - len(flat))
            records = {lane: (flat[2 * i], flat[2 * i + 1]) for i, lane in enumerate(lanes)}
            if placement is not None:
                padded = list(chosen) + [None] * (2 * len(lanes) - len(chosen))
                placement.append({lane: (padded[2 * i], padded[2 * i + 1])
                                  for i, lane in enumerate(lanes)})
        elif placement is not None:
            placement.append({})
        open_row = frontend.vote(open_row, records).open_after
        cycles.append(records)
    if remaining:
        raise packet.FitError("%d cells left after the TC section" % len(remaining))
    return cycles


LOST_LANE_CHOICES = ((1, 2), (7, 8), (13, 14, 15))


def lost_lane_draw(rng, trial):
    """One event with one or two of its record lanes lost: (cfg, cells, tc_counts, losses)."""
    time_mode = trial % 5 == 4
    lane_mask = rng.choice((0xFFFF, 0xFFFE))
    cfg = Config.from_dict({"p": rng.choice((6, 6, 12)), "lane_mask": lane_mask,
                            "time_mode": int(time_mode)})
    kind = rng.choice(("row_showers", "row_showers", "showers", "sparse", "mixed", "full"))
    cells = stimulus.make_event({"kind": kind, "seed": trial, "per_row": rng.randint(1, 9)},
                                cfg).cells
    record_lanes = record_lanes_of(cfg)
    tc_counts = None
    if rng.random() < 0.3:
        tc_counts = [rng.randint(20, 9 * cfg.p - 2) if lane in record_lanes else 0
                     for lane in range(16)]
        if time_mode:
            for group in range(frontend.TIME_GROUPS):
                tc_counts[frontend.TIME_LANE_BASE + group] = max(
                    tc_counts[lane] for lane in frontend.record_lanes(group))
    lanes = set()
    for _ in range(rng.choice((1, 2))):
        choices = [lane for lane in rng.choice(LOST_LANE_CHOICES) if lane in record_lanes]
        lanes.add(rng.choice(choices or record_lanes))
    # A lane lost at word 0 hunts or fails its header; a later one reads an empty FIFO
    losses = {lane: rng.choice((0, rng.randint(1, 9 * cfg.p - 2))) for lane in lanes}
    return cfg, cells, tc_counts, losses


def lost_lane_failure(cfg, cells, tc_counts, losses, rng):
    """Sends the event, loses the lanes and returns what goes wrong for the lanes that stay
    usable, or None."""
    while True:
        try:
            sent = packet.send_event(cells, cfg.p, 6, cfg.lane_mask, (), tc_counts, cfg)
            break
        except packet.FitError:
            cells = cells[:len(cells) // 2]
    lanes = [list(words) for words in sent.lanes]
    aligned = cfg.lane_mask
    for lane, at in losses.items():
        if at:
            lanes[lane][at:] = [None] * (len(lanes[lane]) - at)
        elif rng.random() < 0.5:
            aligned &= ~(1 << lane)
        else:
            lanes[lane][0] ^= 1 << 40
    result = frontend.process_event(lanes, cfg.p, 6, cfg.lane_mask, aligned, cfg)

    expected = []
    for lane in range(16):
        stop = losses.get(lane)
        if stop == 0 or lane not in record_lanes_of(cfg):
            continue
        for k in range(1, sent.tc_counts[lane] + 1):
            if stop is not None and k >= stop:
                break
            for record in (lanes[lane][k] & 0xFFFFFFFF, lanes[lane][k] >> 32):
                if record & 0x3FF:
                    fields = packet.tc_fields(record)
                    expected.append((fields["row"], fields["phi"], fields["layer"],
                                     fields["type"], fields["e"]))
    got = sorted((c.row, c.phi, c.layer, c.type, c.e) for c in result.cells)
    if got != sorted(expected):
        return "%d of %d records of the usable lanes accepted" % (len(got), len(expected))
    for lane, state in enumerate(result.lanes):
        if state.dropped or state.disagreements or lane not in losses and state.lost_at:
            return "lane %d drops %d records and disagrees on %d cycles" % (
                lane, state.dropped, state.disagreements)
    return None


def record_lanes_of(cfg):
    return [lane for lane in range(16) if cfg.lane_mask >> lane & 1
            and (not cfg.time_mode or lane < frontend.TIME_LANE_BASE)]


@check
def lost_lanes_lose_nothing_else():
    rng = random.Random(77)
    for trial in range(400):
        draw = lost_lane_draw(rng, trial)
        failure = lost_lane_failure(*draw, rng)
        assert failure is None, (trial, draw[3], failure)


@check
def vote_sender_fails_with_lost_lanes():
    rng = random.Random(77)
    saved = packet.plan_tc, packet.check_rows
    packet.plan_tc, packet.check_rows = vote_plan_tc, lambda cycles: None
    failures = 0
    try:
        for trial in range(400):
            failures += lost_lane_failure(*lost_lane_draw(rng, trial), rng) is not None
    finally:
        packet.plan_tc, packet.check_rows = saved
    assert failures, "the earlier sender loses no record on these draws"


# DIRECTED CLUSTERING CASES
@check
def equidistant_goes_to_lower_id():
    cfg = Config()
    cells = stimulus.make_event({"kind": "equidistant"}, cfg).cells
    _, result, clusters = through_model(cells, cfg)
    seeds = clusters.seeds
    for cell, index in zip(clusters.cells, clusters.ids):
        if cell.e <= 2:
            distances = [(cell.row - r) ** 2 + (cell.phi - p) ** 2 for r, p in seeds]
            best = min(distances)
            ties = [i for i, d in enumerate(distances) if d == best]
            assert len(ties) == 2, (cell, seeds)
            assert index == ties[0]


@check
def seed_caps():
    cfg = Config()
    _, _, many = through_model(stimulus.make_event({"kind": "many_maxima"}, cfg).cells, cfg)
    assert len(many.seeds) == 128 and many.seed_cap and not many.window_cap
    _, _, window = through_model(stimulus.make_event({"kind": "window_overflow"}, cfg).cells, cfg)
    assert len(window.seeds) == 32 and window.window_cap and not window.seed_cap
    _, _, rows = through_model(stimulus.make_event({"kind": "seed_rows"}, cfg).cells, cfg)
    assert len(rows.seeds) == 128 and not rows.seed_cap and not rows.window_cap
    assert rows.seeds[32][0] == rows.seeds[0][0] + 8


@check
def q_cap():
    for p, spec in ((6, {"kind": "dense_last_rows", "first_row": 0}),
                    (12, {"kind": "dense_last_rows"})):
        cfg = Config.from_dict({"p": p})
        cells = stimulus.make_event(dict(spec, seed=p), cfg).cells
        _, result, clusters = through_model(cells, cfg)
        event_invariants(cells, cfg, result, clusters)
        assert clusters.q_cap
        stored = []
        for word in clusters.words:
            waiting = sum(1 for other in stored if other.ready > word.k)
            assert word.stored == (waiting < cluster.Q_CAP)
            if word.stored:
                stored.append(word)
        unstored = [c for w in clusters.words if not w.stored for c in w.cells]
        assert all(clusters.ids[clusters.cells.index(c)] == -1 for c in unstored[:20])


@check
def release_stream_order():
    cfg = Config()
    rng = random.Random(7)
    events = []
    for index in range(6):
        cells = random_cells(rng, 500, cfg)
        _, result, clusters = through_model(cells, cfg)
        events.append((index * 54, clusters.words, clusters.seeds, result.t_max, cfg.p))
    cycles = [c for per_event in cluster.release_stream(events) for c in per_event if c is not None]
    assert all(b > a for a, b in zip(cycles, cycles[1:]))
    for (start, words, _, _, _), per_event in zip(events, cluster.release_stream(events)):
        for word, at in zip(words, per_event):
            assert at is None or at >= start + word.ready


# RELEASE DEADLINE
DEADLINE = cluster.DEADLINE
DELAY = cluster.SEED_DELAY


def old_release_stream(events):
    """Release cycles of (start, words) events as they were before the deadline."""
    last = None
    result = []
    for start, words in events:
        cycles = []
        for word in words:
            at = None
            if word.stored:
                at = start + word.ready if last is None else max(start + word.ready, last + 1)
                last = at
            cycles.append(at)
        result.append(cycles)
    return result


def old_parts(clusters, cfg):
    parts = []
    for word in clusters.words:
        if word.stored:
            parts += cluster.assign_parts(word.cells, word.pair, clusters.seeds, clusters.weights,
                                          cfg)
        else:
            parts += [[] for _ in word.cells]
    return parts


class Reference:
    """One event of reference_stream, with H(t) and the deadline test over every cycle."""

    def __init__(self, start, p, words, seeds, t_max):
        self.start = start
        self.words = words
        self.seeds = seeds
        self.origin = start + 9 * p - 2 + DELAY
        self.final = start + t_max + DELAY
        self.groups = (len(seeds) + 3) // 4
        self.stored = [i for i, word in enumerate(words) if word.stored]
        self.cycles = [None] * len(words)
        self.discarded = [False] * len(words)
        self.budgets = [None] * len(words)
        self.released = []          # (cycle, floor)
        self.first = self.discard = self.ended = self.handoff = None
        self.handed = 0
        self.largest = None         # largest (t - E) + B(t) on the cycles tested
        self.tested = 0

    def waiting(self):
        return [i for i in self.stored if self.cycles[i] is None and not self.discarded[i]]

    def budget(self, cycle):
        return (cycle - self.origin) + self.groups - self.handed

    def closed_groups(self, cycle):
        def closed(row):
            if self.ended is not None and self.ended < cycle:
                return True
            return any(at < cycle and floor > row + 3 for at, floor in self.released)
        count = 0
        while count < self.groups:
            members = self.seeds[4 * count:4 * count + 4]
            if len(members) < 4 and cycle < self.final:
                break
            if not all(closed(row) for row, _ in members):
                break
            count += 1
        return count

    def hand_off(self, cycle):
        begun = [at for at in (self.first, self.discard) if at is not None]
        if begun and cycle >= min(begun) and self.handed < self.closed_groups(cycle):
            self.handed += 1
            self.handoff = cycle


def reference_stream(events):
    """Release, discard and hand-off of (start, p, words, seeds, t_max) events sharing the FIFO,
    cycle by cycle over the whole stream, as the text gives them."""
    state = [Reference(*event) for event in events]
    order = [(number, i) for number, event in enumerate(state) for i in event.stored]
    cycle = min([event.start for event in state] + [0])
    while order or any(event.stored and event.handed < event.groups for event in state):
        # The deadline, on every cycle from E while a stored word waits
        stopped = None
        for number, event in enumerate(state):
            waiting = event.waiting()
            if not waiting or cycle < event.origin:
                continue
            budget = event.budget(cycle)
            event.tested += 1
            event.largest = budget if event.largest is None else max(event.largest, budget)
            if budget > DEADLINE:
                event.discard = event.ended = cycle
                event.budgets[waiting[0]] = budget
                for i in waiting:
                    event.discarded[i] = True
                stopped = number if stopped is None else min(stopped, number)
        order = [(number, i) for number, i in order if not state[number].discarded[i]]

        # One word from the head, never from an event after one discarded on this cycle
        if order:
            number, i = order[0]
            event = state[number]
            ready = event.start + event.words[i].ready <= cycle
            if ready and (stopped is None or number <= stopped):
                event.cycles[i] = cycle
                event.budgets[i] = event.budget(cycle)
                event.first = cycle if event.first is None else event.first
                event.released.append((cycle, event.words[i].floor))
                order.pop(0)
                if not event.waiting():
                    event.ended = cycle

        for event in state:
            event.hand_off(cycle)
        cycle += 1
    return state


def check_release(events, releases, bounded=True):
    """Checks a stream of (start, p, words, seeds, t_max) against reference_stream.

    Returns the discards, the discards whose next event released its first word on the cycle
    after, and the cycles from E on which a stored word waited and none was released.
    """
    reference = reference_stream(events)
    discards = following = idle = 0
    last = None
    for index, (event, released, expected) in enumerate(zip(events, releases, reference)):
        start, p, words, seeds, t_max = event
        where = (index, start, p, t_max)
        assert released.deadline_start == expected.origin == start + 9 * p - 2 + DELAY
        assert released.cycles == expected.cycles, where
        assert released.discarded == expected.discarded, where
        assert released.budgets == expected.budgets, where
        assert released.first == expected.first and released.discard == expected.discard, where
        assert released.handoff == expected.handoff, where
        if not expected.stored:
            assert released.last == last
            continue

        # The rule on every cycle tested, the discard exactly past K, and the bound
        if expected.discard is None:
            assert expected.largest is None or expected.largest <= DEADLINE
        else:
            head = expected.discarded.index(True)
            assert expected.largest == DEADLINE + 1 == expected.budgets[head]
            discards += 1
            following += index + 1 < len(events) and \
                releases[index + 1].first == expected.discard + 1
        if expected.groups:
            assert expected.handed == expected.groups
            # The bound needs E at or after T_max + S and E spaced as a legal P spaces them
            assert not bounded or expected.handoff <= expected.origin + DEADLINE + 1, where

        # Consecutive events: one word per cycle, the next event after the end of this one
        sent = [at for at in expected.cycles if at is not None]
        assert all(b > a for a, b in zip(sent, sent[1:]))
        assert not sent or last is None or sent[0] > last
        last = max([last if last is not None else -1] + sent +
                   [expected.discard if expected.discard is not None else -1])
        assert released.last == last, where
        tested = max(expected.discard if expected.discard is not None else max(sent),
                     expected.origin - 1) - expected.origin + 1
        idle += tested - sum(1 for at in sent if at >= expected.origin) - \
            (expected.discard is not None)
    return discards, following, idle


def stream_of(pool, rng, count):
    """Events of the pool on consecutive slots, with tail and transition gaps now and then."""
    events = []
    start = rng.randrange(50)
    for _ in range(count):
        p, words, seeds, t_max = rng.choice(pool)
        events.append((start, p, words, seeds, t_max))
        start += 9 * p + rng.choice([0, 0, 0, 0, rng.randrange(1, p), 9 * rng.randrange(1, 20)])
    return events


def synthetic_event(rng, p, t_max, seed_count, fill, stall=None):
    """Words of random cells on a legal row schedule, and random seeds in raster order."""
    cycles = []
    open_row = 0
    for k in range(1, t_max + 1):
        if stall is not None and open_row >= stall:
            pair = after = open_row
        else:
            pair = min(open_row + rng.randrange(2), cluster.ROWS - 1)
            after = rng.randint(open_row, min(pair + 1, cluster.ROWS - 1))
        if k == t_max:
            after = cluster.ROWS
        rows = [pair] if pair == cluster.ROWS - 1 else [pair, pair + 1]
        cells = [cluster.Cell(slot, rng.choice(rows), rng.randrange(cluster.PHI_BINS), 0, 0, 1,
                              E=1) for slot in range(rng.randint(0, fill))]
        cycles.append(cluster.TcCycle(k, open_row, after, pair, cells))
        open_row = min(after, cluster.ROWS - 1)
    seeds = []
    for row, phi in sorted({(rng.randrange(cluster.ROWS), rng.randrange(cluster.PHI_BINS))
                            for _ in range(seed_count)}):
        in_window = sum(1 for other, _ in seeds if row - 7 <= other <= row)
        if len(seeds) < cluster.SEEDS_MAX and in_window < cluster.SEED_WINDOW:
            seeds.append((row, phi))
    words, _ = cluster.release(cycles)
    return p, words, seeds, t_max


def synthetic_pool(rng):
    pool = []
    for _ in range(160):
        p = rng.choice((6, 6, 8, 12, 24))
        t_max = rng.choice((9 * p - 2, 9 * p - 2, rng.randrange(1, 12),
                            rng.randrange(1, 9 * p - 1)))
        pool.append(synthetic_event(rng, p, t_max, rng.choice((0, 20, 60, 200, 400)),
                                    rng.choice((4, 16, 32, 32)),
                                    rng.choice((None, None, rng.randrange(8, 64)))))
    # Short events with many seeds, to follow a long residual
    for t_max in (1, 2, 3, 5, 8):
        pool.append(synthetic_event(rng, 6, t_max, 300, 32))
    # Seed counts that are a multiple of four and one more, so the last group is full or short
    for count in (8, 9, 64, 65, 128):
        p, words, seeds, t_max = synthetic_event(rng, 6, 52, 400, 32, rng.randrange(20, 40))
        pool.append((p, words, seeds[:count], t_max))
    return pool


@check
def deadline_on_synthetic_streams():
    rng = random.Random(44)
    pool = synthetic_pool(rng)
    discards = following = idle = unchanged = 0
    for _ in range(60):
        events = stream_of(pool, rng, 14)
        releases = cluster.release_events([(s, w, seeds, t, p) for s, p, w, seeds, t in events])
        found = check_release(events, releases)
        discards += found[0]
        following += found[1]
        idle += found[2]

        # Every event before the first discard releases as without the deadline
        old = old_release_stream([(s, w) for s, _, w, _, _ in events])
        for released, cycles in zip(releases, old):
            if released.discard is not None:
                break
            assert released.cycles == cycles
            unchanged += 1
    print("     %d discards in 840 synthetic events, %d followed on the next cycle, %d events "
          "before a discard as without the deadline, %d idle cycles from E with a word waiting"
          % (discards, following, unchanged, idle))
    assert discards and following and not idle


@check
def deadline_every_cycle():
    """Streams that no legal P gives, with E before T_max + S and events crowded into one
    another, so words still wait for releasability or behind a residual from E on."""
    rng = random.Random(47)
    pool = synthetic_pool(rng)
    discards = idle = whole = 0
    for _ in range(40):
        events = []
        start = rng.randrange(50)
        for _ in range(12):
            p, words, seeds, t_max = rng.choice(pool)
            short = rng.randint(1, p)
            events.append((start, short, words, seeds, t_max))
            start += rng.choice((9 * short, 9 * p, rng.randrange(1, 9 * p)))
        releases = cluster.release_events([(s, w, seeds, t, p) for s, p, w, seeds, t in events])
        found = check_release(events, releases, bounded=False)
        discards += found[0]
        idle += found[2]
        whole += sum(1 for released in releases
                     if released.discard is not None and released.first is None)
    print("     %d discards in 480 events, %d of them before any release, %d idle cycles from E "
          "with a word waiting" % (discards, whole, idle))
    assert discards and idle and whole


def front_end_pool(rng):
    """Events of the designed kinds and random cells through the sender and front end."""
    pool = []
    kinds = [(6, {"kind": "dense_last_rows", "first_row": 0}), (12, {"kind": "dense_last_rows"}),
             (12, {"kind": "dense_last_rows", "rows": 4}), (6, {"kind": "seed_rows", "first": 4}),
             (12, {"kind": "seed_rows", "first": 36}), (6, {"kind": "many_maxima"}),
             (6, {"kind": "full"}), (12, {"kind": "showers", "count": 30}),
             (24, {"kind": "dense_last_rows"}), (24, {"kind": "full"}),
             (6, {"kind": "window_overflow"}), (6, {"kind": "empty"})]
    for number, (p, spec) in enumerate(kinds):
        cfg = Config.from_dict({"p": p})
        cells = stimulus.make_event(dict(spec, seed=number), cfg).cells
        pool.append((cfg, through_model(cells, cfg)[1]))
    for _ in range(6):
        cfg = Config.from_dict({"p": rng.choice((6, 12))})
        cells = random_cells(rng, rng.randint(100, 16 * (9 * cfg.p - 2)), cfg)
        while True:
            try:
                pool.append((cfg, through_model(cells, cfg)[1]))
                break
            except packet.SenderError:
                cells = cells[:len(cells) // 2]
    return pool


@check
def deadline_on_front_end_streams():
    rng = random.Random(45)
    pool = front_end_pool(rng)
    discards = 0
    for _ in range(8):
        events = []
        clustered = []
        last = None
        start = rng.randrange(50)
        for _ in range(10):
            cfg, result = rng.choice(pool)
            clusters = cluster.cluster_event(result.tc_cycles, cfg, start, last)
            last = clusters.released.last
            events.append((start, cfg.p, clusters.words, clusters.seeds, result.t_max))
            clustered.append((cfg, result, clusters))
            start += 9 * cfg.p + rng.choice([0, 0, 0, rng.randrange(1, cfg.p)])
        releases = cluster.release_events([(s, w, seeds, t, p) for s, p, w, seeds, t in events])
        assert [r.cycles for r in releases] == [c.released.cycles for _, _, c in clustered]
        check_release(events, releases)

        for cfg, result, clusters in clustered:
            released = clusters.released
            assert sum(s.E for s in clusters.sums) + clusters.unclustered == clusters.total
            assert clusters.total == result.total
            offset = 0
            for word, at in zip(clusters.words, released.cycles):
                parts = clusters.parts[offset:offset + len(word.cells)]
                assert at is not None or not any(parts)
                offset += len(word.cells)
            if released.discard is None:
                # Unchanged from the release without the deadline
                assert clusters.parts == old_parts(clusters, cfg)
                assert clusters.q_cap == cluster.release(result.tc_cycles)[1]
            else:
                discards += 1
                assert clusters.q_cap
    print("     %d events discarded in 80 front-end events" % discards)
    assert discards


@check
def deadline_directed():
    # The Q cap with 32 seeds in the last four rows, never closed by a floor. T_max is two
    # short of 9P - 2, so the release starts two cycles before E and 45 - K words go.
    cfg = Config.from_dict({"p": 12})
    cells = stimulus.make_event({"kind": "dense_last_rows", "rows": 4, "seed": 143}, cfg).cells
    _, result, alone = through_model(cells, cfg)
    assert len(alone.seeds) == 32 and min(row for row, _ in alone.seeds) >= cfg.rows - 4
    origin = 9 * 12 - 2 + DELAY
    released = alone.released
    assert released.deadline_start == origin and result.t_max == 9 * 12 - 4
    assert released.first == origin - 2 and released.discard == origin + DEADLINE - 8 + 1
    assert sum(released.discarded) == 45 - DEADLINE and alone.q_cap
    assert released.handoff == origin + DEADLINE + 1

    # Behind it, a short event with many seeds is released after its T_max + S, before its E
    rng = random.Random(46)
    _, words, seeds, t_max = synthetic_event(rng, 12, 2, 400, 32)
    start = 9 * 12
    behind = cluster.release_event(start, words, seeds, t_max, released.last, p=12)
    assert behind.first == released.discard + 1 > start + t_max + DELAY
    assert behind.discard is None and behind.last < behind.deadline_start

    # An event with early words behind the discard releases its first word on the next cycle
    _, words, seeds, t_max = synthetic_event(rng, 12, 9 * 12 - 2, 10, 32)
    following = cluster.release_event(start, words, seeds, t_max, released.last, p=12)
    assert following.first == released.discard + 1 < start + t_max + DELAY

    # Same P, so E does not depend on T_max
    short = cluster.release_event(0, words[:3], seeds, 3, p=12)
    assert short.deadline_start == following.deadline_start - start

    # A full last group is handed off once closed, a short one at T_max + S
    cycles = [cluster.TcCycle(k, k - 1, k if k < 30 else cluster.ROWS, k - 1,
                              [cluster.Cell(0, k - 1, 10, 0, 0, 1, E=1)]) for k in range(1, 31)]
    words, _ = cluster.release(cycles)
    seeds = [(row, 20) for row in (1, 1, 2, 2, 3, 3, 4, 4, 5)]
    full = cluster.release_event(0, words, seeds[:8], 30, p=6)
    part = cluster.release_event(0, words, seeds, 30, p=6)
    assert full.handoff < 30 + DELAY == part.handoff
    assert full.cycles == part.cycles == old_release_stream([(0, words)])[0]


@check
def histogram_saturates():
    cfg = Config.from_dict({"prescale": {5: 255}, "gain": {0: 4095}})
    cells = [frontend.calibrate(stimulus.make_cell(5, 9, 0, 1023, 0), cfg) for _ in range(100)]
    hist = cluster.histogram(cells, cfg)
    assert hist[5, 9] == (1 << 20) - 1
    smoothed = cluster.smooth(hist, cfg)
    assert smoothed.max() < 1 << 22


# FORMATS
@check
def crc_round_trip():
    rng = random.Random(3)
    words = [rng.getrandbits(64) for _ in range(53)]
    crc = packet.crc32(words)
    data = b"".join(w.to_bytes(8, "little") for w in words)
    assert crc == zlib.crc32(data)
    lanes = packet.send_event(random_cells(rng, 300, Config()), 6, 12).lanes
    for lane in lanes:
        assert lane[-1] & 0xFFFFFFFF == packet.crc32(lane[:-1])
    broken = [list(lane) for lane in lanes]
    broken[4][7] ^= 1 << 40
    result = frontend.process_event(broken, 6, 12)
    assert result.flags & frontend.FLAG_CRC and result.lanes[4].crc_error


@check
def record_fields():
    value = packet.tc_record(46, 63, 191, 3, 1023)
    assert packet.tc_fields(value) == {"layer": 46, "row": 63, "phi": 191, "type": 3, "e": 1023}
    header = packet.header_word(0, 52, 0)
    assert packet.header_fields(header) == {"marker": 0xD5, "bc0": 1, "tag": 0,
                                            "tc_count": 52, "tower_count": 0}
    assert packet.tower_fields(packet.tower_record(2047, 65535)) == \
        {"valid": 1, "tower": 2047, "energy": 65535}


@check
def registers():
    cfg = Config()
    assert cfg.write(ADDR_TM_PERIOD, 24) and cfg.p == 24
    assert not cfg.write(ADDR_TM_PERIOD, 5) and cfg.p == 24
    assert cfg.write(ADDR_LAYER + 4 * 46, 0x12_3FFF) and cfg.r2[46] == 18 and cfg.region[46] == 3
    assert not cfg.write(ADDR_LAYER, 19 << 16)
    assert not cfg.write(ADDR_ROW, 7 << 8)
    for addr in cfg.addresses():
        assert Config().read(addr) == Config().image()[addr]
    copy = Config()
    for addr, data in cfg.writes_from():
        assert copy.write(addr, data)
    assert copy == cfg


@check
def properties_within_tolerance():
    rng = random.Random(5)
    for _ in range(3000):
        sums = cluster.ClusterSums()
        cells = [stimulus.make_cell(rng.randrange(64), rng.randrange(192), rng.randrange(47),
                                    rng.randint(1, 1023)) for _ in range(rng.randint(1, 30))]
        for cell in cells:
            frontend.calibrate(cell, Config())
        sums = cluster.accumulate(cells, [0] * len(cells), 1)[0]
        if sums.E == 0:
            continue
        exact, reference = props.properties(sums), props.reference(sums)
        for name in props.FIELDS:
            limit = 2 if name.startswith("width") else 1
            assert abs(exact[name] - reference[name]) <= limit, (name, exact, reference)


@check
def reciprocal_bounds():
    rng = random.Random(9)
    energies = [1, 2, 3, 255, 256, (1 << 29) - 1]
    energies += [rng.randrange(1, 1 << 29) for _ in range(20000)]
    for energy in energies:
        n, r1 = props.reciprocal(energy)
        normalized = energy << (23 - n) if n <= 23 else energy >> (n - 23)
        assert (1 << 19) - 1 <= r1 < 1 << 20
        assert r1 <= (1 << 43) / normalized
        assert abs(r1 - (1 << 43) / normalized) < 5e-6 * (1 << 43) / normalized


@check
def tree_scores():
    cfg = Config.from_dict({"tree_count": 2})
    cfg.tree_feature[0][0] = 9
    cfg.tree_threshold[0][0] = 100
    cfg.tree_leaf[0][0] = 5          # left at every node
    cfg.tree_leaf[0][8] = -7         # right from the root, then left three times
    cfg.tree_leaf[1][0] = 2047
    low = [0] * 9 + [100, 0, 0]
    high = [0] * 9 + [101, 0, 0]
    assert output.tree_score(low, cfg) == 5 + 2047
    assert output.tree_score(high, cfg) == -7 + 2047
    cfg.tree_count = 32
    for tree in range(32):
        cfg.tree_leaf[tree][0] = 2047
        cfg.tree_leaf[tree][8] = 2047
    assert output.tree_score(low, cfg) == 0x7FFF
    for tree in range(32):
        cfg.tree_leaf[tree][0] = -2048
    assert output.tree_score(low, cfg) == -0x8000
    cfg.tree_count = 0
    assert output.tree_score(high, cfg) == 0


@check
def tree_score_in_record():
    cfg = Config.from_dict({"tree_count": 1})
    cfg.tree_feature[0] = [10] * 15
    cfg.tree_threshold[0] = [1] * 15
    cfg.tree_leaf[0][0] = -5
    cfg.tree_leaf[0][15] = 9
    cells = [stimulus.make_cell(20, 50, 3, 900), stimulus.make_cell(40, 100, 3, 900),
             stimulus.make_cell(40, 101, 3, 100)]
    _, _, clusters = through_model(cells, cfg)
    scores = [output.parse_record(output.cluster_record(index, sums, cfg))["score"]
              for index, sums in enumerate(clusters.sums)]
    # A cell count equal to the threshold goes left; two cells go right at every node
    assert [total.count for total in clusters.sums] == [1, 2] and scores == [0xFFFB, 9]


@check
def layer_span_feature():
    spread = cluster.ClusterSums()
    spread.first, spread.last = 3, 40
    assert output.features(props.properties(spread), spread)[11] == 37
    for first, last in ((0, 0), (12, 12), (40, 3), (46, 0)):
        sums = cluster.ClusterSums()
        sums.first, sums.last = first, last
        expected = last - first if last >= first else 0
        assert output.features(props.properties(sums), sums)[11] == expected


# WHOLE CHIP
def frames_on_schedule(model):
    out = {cycle: (value, sof) for cycle, value, sof in model.out}
    for event in model.events:
        if event.header is None or event.frame + event.selection.n > max(out):
            continue
        value, sof = out[event.frame]
        assert sof
        header = output.parse_header(value)
        assert header.seq == event.seq and header.bunch == event.bunch and header.p == event.p
        assert header.flags & frontend.FLAG_LATE == 0
        records = [out[event.frame + i][0] for i in range(1, header.n + 1)]
        sent = sum(output.parse_record(w)["E"] for w in records if w)
        assert sent + header.not_sent + header.unclustered == header.total
    frames = sorted((e.frame, e.frame_end) for e in model.events if e.header is not None)
    assert all(a[1] < b[0] for a, b in zip(frames, frames[1:]))


def stream_carried(model):
    """The chip's events release as one stream, across tail and transition gaps."""
    events = [event for event in model.events if event.clusters is not None]
    stream = [(event.start, event.p, event.clusters.words, event.clusters.seeds,
               event.result.t_max) for event in events]
    releases = cluster.release_events([(s, w, seeds, t, p) for s, p, w, seeds, t in stream])
    check_release(stream, releases)
    for event, released in zip(events, releases):
        assert event.clusters.released == released
        if released.discard is not None:
            assert event.header.flags & frontend.FLAG_Q_CAP
    return sum(1 for released in releases if released.discard is not None)


def without_deadline(case):
    """The chip run of a case with the deadline out of reach."""
    original = cluster.release_event

    def unbounded(*args, **kwargs):
        return original(*args, **dict(kwargs, K=1 << 30))
    cluster.release_event = unbounded
    try:
        return chip.run(stimulus.build(case).stimulus)
    finally:
        cluster.release_event = original


@check
def chip_smoke():
    scenario = stimulus.build(run.load_case("smoke"))
    model = chip.run(scenario.stimulus)
    frames_on_schedule(model)
    assert model.events[0].start == scenario.lock_cycle
    flags = [e.header.flags for e in model.events[:10]]
    assert flags[0] == 0
    assert flags[6] & frontend.FLAG_SEED_CAP and flags[7] & frontend.FLAG_WINDOW_CAP
    assert flags[9] & frontend.FLAG_TOWER
    assert all(f & frontend.FLAGS_LANE_FAULTS == 0 for f in flags)


@check
def chip_lane_faults():
    model = chip.run(stimulus.build(run.load_case("lane_faults")).stimulus)
    frames_on_schedule(model)
    events = model.events
    assert events[2].header.flags & frontend.FLAG_CRC and events[2].header.error_lanes == 1 << 3
    assert events[3].header.flags & frontend.FLAG_HEADER and not events[3].header.usable >> 7 & 1
    assert events[4].result.lanes[0].lost_at == 20
    assert events[5].result.lanes[1].lost_at is not None
    assert events[6].result.lanes[9].disagreements == frontend.DISAGREE_LIMIT
    assert events[7].result.lanes[12].lost_at == 15
    # Every lane is back after the next BC0
    first = next(e for e in events if e.orbit == 1)
    assert first.header.usable == 0xFFFF and first.header.error_lanes == 0


def vote_window_run(skew, fault):
    """Lane 4 voted out on word 49 of slot 170, the last of an orbit of 171 slots, with the
    given fault on its later words."""
    case = {"config": {"p": 6, "orbit_length": 1026, "latency": 126}, "crossings": 1040,
            "skew": [2] * 16,
            "events": [{"kind": "empty"}] * 170 + [{"kind": "full", "seed": 705}]}
    plan = {"skew": {4: skew},
            "faults": [dict(event=170, lane=4, kind="garbage", word=46, cycles=1),
                       dict(fault, event=170, lane=4)]}
    scenario = stimulus.build(case, plan)
    model = chip.run(scenario.stimulus)
    window, = model.vote_windows
    assert (window.lane, window.seq, window.known) == (4, 170, window.judged + 5)
    assert window.judged == model.events[170].start + 49
    # The lane hunts from the judged read, so it aligns on the header of slot 171 and the empty
    # read before the vote counts nothing
    assert model.events[171].result.usable0 >> 4 & 1
    assert model.stats.alignment_losses[4] == 1
    return window


@check
def vote_window_empty_read_and_bc0():
    # Skew 3 without the last two words: the header arrives, then the next read finds it too new
    window = vote_window_run(3, dict(kind="down", word=52, cycles=2))
    assert window.headers == [window.judged + 2] and window.empty_read == window.judged + 3

    # Skew 2 with word 51 one cycle late: the empty read comes first
    window = vote_window_run(2, dict(kind="late", word=51, cycles=1))
    assert window.empty_read == window.judged + 2 and window.headers == [window.judged + 3]


def gapless_lane4_run(skew, faults):
    """Lane 4 with the given faults on slot 170, the last of an orbit of 171 slots."""
    case = {"config": {"p": 6, "orbit_length": 1026, "latency": 126}, "crossings": 1040,
            "skew": [2] * 16,
            "events": [{"kind": "empty"}] * 170 + [{"kind": "full", "seed": 705}]}
    plan = {"skew": {4: skew}, "faults": [dict(fault, event=170, lane=4) for fault in faults]}
    return chip.run(stimulus.build(case, plan).stimulus)


@check
def lane_lost_alone_before_second_bc0():
    # Word 52 looks like a BC0 header and word 51 is lost, so the read of word 51 finds the FIFO
    # empty three cycles before the BC0 slot. The real header arrives after the loss and is kept.
    model = gapless_lane4_run(2, [dict(kind="bc0word", word=52, cycles=1),
                                  dict(kind="down", word=51, cycles=1)])
    start = model.events[171].start
    assert not model.vote_windows
    assert model.events[170].result.lanes[4].lost_at == 51
    assert model.events[171].result.usable0 >> 4 & 1
    assert model.lane_stat(4, chip.STAT_LOSSES, start - 4) == 0
    assert model.lane_stat(4, chip.STAT_LOSSES, start - 3) == 1
    assert model.lane_stat(4, chip.STAT_STATUS, start - 1) == 0
    assert model.lane_stat(4, chip.STAT_STATUS, start) == chip.STATUS_ALIGNED | chip.STATUS_USABLE
    words = model.lane_stat(4, chip.STAT_WORDS, start - 4)
    assert model.lane_stat(4, chip.STAT_WORDS, start - 1) == words
    assert model.lane_stat(4, chip.STAT_WORDS, start) == words + 1


@check
def vote_pending_at_failed_word0():
    # The CRC word is lost at skew 4, so the lane reads the BC0 header one word early and fails
    # word 0 while the vote on word 51 is pending. The header arrived before the judged read.
    model = gapless_lane4_run(4, [dict(kind="garbage", word=48, cycles=1),
                                  dict(kind="down", word=53, cycles=1)])
    start = model.events[171].start
    window, = model.vote_windows
    assert window.judged == start - 3 and window.headers == []
    assert window.failed_header == start and window.counted == start
    assert not model.events[171].result.usable0 >> 4 & 1
    assert model.stats.header_errors[4] == 0 and model.stats.alignment_losses[4] == 1
    assert model.lane_stat(4, chip.STAT_LOSSES, start - 1) == 0
    assert model.lane_stat(4, chip.STAT_LOSSES, start) == 1
    assert model.lane_stat(4, chip.STAT_STATUS, start - 1) == chip.STATUS_ALIGNED | chip.STATUS_USABLE
    assert model.lane_stat(4, chip.STAT_STATUS, start) == 0
    assert model.lane_stat(4, chip.STAT_STATUS, start + 100) == 0


@check
def chip_mode_change():
    model = chip.run(stimulus.build(run.load_case("mode_change")).stimulus)
    frames_on_schedule(model)
    stream_carried(model)
    # P 12 -> 6 and L 126 -> 120 with no tail gap in the old orbit of 1032:
    # 9 * (0 + g + 6) + 120 >= 9 * 12 + 126 gives g = 7 (Transition gap)
    assert [gap for _, _, gap, _ in model.orbits] == [0, 7, 0]
    assert not [r for r in model.apb_results if not r[3]]
    orbit1 = [e for e in model.events if e.orbit == 1]
    assert orbit1[0].bunch == 7 and orbit1[0].p == 6 and orbit1[-1].bunch + 6 <= 1032


@check
def chip_deadline_discards():
    for name, expected in (("top_latency_p12", 3), ("top_latency_p6", None)):
        case = run.load_case(name)
        model = chip.run(stimulus.build(case).stimulus)
        frames_on_schedule(model)
        discards = stream_carried(model)
        assert expected is None or discards == expected, (name, discards)
        assert model.stats.q_cap == sum(1 for event in model.events
                                        if event.clusters is not None and event.clusters.q_cap)

        # Frames of the events that keep every word are those of the chip without the deadline
        free = without_deadline(case)
        changed = 0
        for event, other in zip(model.events, free.events):
            assert (event.seq, event.start) == (other.seq, other.start)
            if event.clusters is None:
                continue
            if event.clusters.released.discard is None:
                assert event.words == other.words, (name, event.seq)
            else:
                changed += event.words != other.words
        print("     %s: %d events discarded, %d frames changed by it" % (name, discards, changed))


@check
def chip_orbit_wrap_and_fast_control():
    case = {"config": {"orbit_length": 1024, "p": 7}, "crossings": 2100,
            "events": [{"kind": "sparse", "seed": 1}],
            "fc": [{"crossing": 1023, "l1a": 1}, {"crossing": 1500, "offset": 3},
                   {"crossing": 1600, "drop": True}, {"crossing": 1700, "bc0": 1}]}
    scenario = stimulus.build(case)
    model = chip.run(scenario.stimulus)
    frames_on_schedule(model)
    stream_carried(model)
    orbit0 = [e for e in model.events if e.orbit == 0]
    assert orbit0[-1].bunch == (1024 // 7 - 1) * 7
    assert model.events[len(orbit0)].bunch == 0 and model.events[len(orbit0)].orbit == 1
    assert model.stats.spacing_errors == 2 and model.stats.bc0_errors == 1
    assert model.orbits[1][1] - model.orbits[0][1] == 9 * 1024


# READOUT
def towers_with(nonzero):
    totals = [0] * 2048
    for tower in nonzero:
        totals[tower] = 100
    return readout.towers_of(totals)


def held(crossing, sent=0, nonzero=(), frame=None, p=6):
    """An event written at crossing with a frame header and sent empty records."""
    start = 9 * crossing
    frame = start + 9 * p - 1 + 126 if frame is None else frame
    words = [(0xC5 << 56) | crossing] + [(1 << 63) | index for index in range(sent)]
    return readout.Held(crossing & 0xFFFF, 1, start, frame, p, sent, words, towers_with(nonzero))


def segment(events, latency=100, depth=2):
    cfg = Config()
    cfg.l1a_latency = latency
    cfg.throttle_depth = depth
    return readout.Segment(0, 10 ** 6, 0, [(0, 0, cfg)], {event.slot: event for event in events})


def l1as(crossings):
    return {9 * crossing: (0, 1) for crossing in crossings}


@check
def tower_copy_times():
    assert readout.tower_copy_time(towers_with([])) == 128
    # Sixteen entries in group 0 make eight words, two cycles
    assert readout.tower_copy_time(towers_with(range(16))) == 129
    # Nine entries write four words and carry one into group 1
    assert readout.tower_copy_time(towers_with(list(range(9)) + [16])) == 128
    assert readout.tower_copy_time(towers_with(range(10))) == 129
    # The last group rounds up: nine entries are five words
    assert readout.tower_copy_time(towers_with(range(2032, 2041))) == 129
    # A carried entry and sixteen towers make nine words in group 127, three cycles
    assert readout.tower_copy_time(towers_with([2031] + list(range(2032, 2048)))) == 130
    # Groups 0 to 63 write seven or eight words each
    assert readout.tower_copy_time(towers_with(range(1022))) == 128 + 64
    assert readout.is_sparse(1022) and not readout.is_sparse(1023)
    assert readout.tower_copy_time(towers_with(range(1023))) == 128
    event = held(0, sent=3)
    assert event.copy_time == 1 + 4 + 128 and event.payload == 16


@check
def readout_full_and_short():
    events = [held(0, sent=2, nonzero=[5, 7, 2047])]
    result = readout.Readout(segment(events), readout.Port([]))
    result.run(l1as([100, 101]))
    full, short = result.records
    assert full.full and not short.full and short.not_held and not short.overflow
    assert (full.accepted, full.start, full.end) == (905, 906, 906 + 1 + 3 + 128 - 1)
    assert (short.accepted, short.start, short.end) == (914, full.end + 1, full.end + 1)

    words = full.words
    assert words[0] >> 56 == 0x5A and words[0] >> 55 & 1 and words[0] >> 52 & 1
    assert words[0] >> 24 & 0xFFFFFF == 0 and words[0] >> 12 & 0xFFF == 100
    assert words[0] & 0xFFF == 4 + 8 + 2 == len(words) - 3
    assert words[1] >> 16 & 0xFFFF == 0 and words[1] >> 15 & 1 and words[1] & 0xFFF == 3
    assert words[2] >> 56 == 0xC5 and words[3:6] == [0, 0, 0]
    assert words[-3:-1] == [(7 << 48) | (100 << 32) | (5 << 16) | 100, (2047 << 16) | 100]
    assert words[-1] == zlib.crc32(b"".join(w.to_bytes(8, "little") for w in words[:-1]))
    assert len(short.words) == 3 and short.words[0] >> 50 == (0x5A << 6) | 0b010000
    assert short.words[0] >> 24 & 0xFFFFFF == 1 and short.words[1] & 0xFFFFFFFF == 0

    # O counts each record's size less the words sent before the decision cycle
    port = readout.Port([(920, 0, 0), (921, 0, 0), (922, 0, 1)])
    result = readout.Readout(segment(events), port)
    result.run(l1as([100, 101]))
    assert result.state(923) == (2 + 14 + 2 - 2, 2, full.end + 2)


@check
def readout_expired_and_overflow():
    # Expired even with an idle engine: a + c_j - W_j > R
    late = held(7, frame=905 + 130 - 12288 - 1)
    result = readout.Readout(segment([late], latency=93), readout.Port([]))
    result.run(l1as([100]))
    record = result.records[0]
    assert record.not_held and record.event is late and result.stats.not_held == 1
    assert record.words[1] >> 15 & 0x1FFFF == (7 << 1) | 1 and record.words[0] & 0xFFF == 0
    late.frame += 1
    result = readout.Readout(segment([late], latency=93), readout.Port([]))
    result.run(l1as([100]))
    assert result.records[0].full and result.records[0].words[1] & 0xFFF == 0

    # Seven dense packets of 1030 words leave 982 free, so the eighth is an overflow record
    dense = [held(crossing, sent=128, nonzero=range(2048), p=24) for crossing in range(8)]
    assert dense[0].payload == 1028 and dense[0].copy_time == 258
    result = readout.Readout(segment(dense, latency=100), readout.Port([]))
    result.run(l1as(range(100, 108)))
    assert [r.full for r in result.records] == [True] * 7 + [False]
    assert result.records[7].overflow and result.records[7].size == 2
    assert result.records[7].words[0] >> 51 & 1 and not result.records[7].words[0] >> 54 & 1


@check
def readout_queue_refusal_and_throttle():
    # Copies of 130 cycles back to back end on 135 + 130k; L1A n decides on cycle 9n + 3
    events = [held(crossing) for crossing in range(40)]
    result = readout.Readout(segment(events), readout.Port([]))
    result.run(l1as(range(100, 140)))
    numbers = [record.number for record in result.records]
    assert numbers[:17] == list(range(17)) and numbers[17] == 30
    refused = list(range(17, 30)) + list(range(31, 40))
    assert [slot // 9 - 100 for slot in result.refused] == refused
    assert result.records[17].lost and result.stats.refused == 22 and result.stats.accepted == 18
    # K - Q < D + 1 from 14 queued records, counted at t0 + 7 with the L1A of that crossing
    assert not result.throttle[9 * 113] and result.throttle[9 * 114]
    assert result.stats.throttled == sum(1 for n in range(100, 140) if result.throttle[9 * n])


@check
def readout_resync_and_throttle_start():
    result = readout.Readout(segment([]), readout.Port([]))
    result.run({9 * 3: (0, 1), 9 * 4: (1, 1), 9 * 5: (1, 0), 9 * 6: (0, 1)})
    assert [record.number for record in result.records] == [0, 0, 0]
    assert result.throttle[0] and not result.throttle[9]
    # Latency 1000 leaves a backlog of R - 9000 - 3 * C_MAX before throttle
    assert readout.R - 9 * 1000 - 3 * readout.C_MAX == 2127


@check
def readout_against_chip_model():
    case = run.load_case("smoke")
    case["config"]["l1a_latency"] = 30
    case["crossings"] = 120
    scenario = stimulus.build(case)
    model = chip.run(scenario.stimulus)
    lock = scenario.lock_cycle
    slots = {lock + 9 * crossing: (0, 1) for crossing in range(30, 100)}
    result, port = readout.simulate(model, scenario.stimulus.cycles, slots)
    by_seq = {event.seq: event for event in model.events}
    for record in result.records:
        if record.full:
            event = by_seq[record.event.seq]
            assert record.event.slot == lock + 9 * ((record.slot - lock) // 9 - 30)
            lanes = output.word_to_lanes(event.words[0])
            assert record.words[2:6] == lanes
    assert sum(last for _, _, last in port.transfers) == len(result.records)
    assert result.stats.full >= 5


def write_trace(folder, case, scenario, result, port):
    lock = scenario.lock_cycle
    with open(os.path.join(folder, "case.json"), "w") as handle:
        json.dump(case, handle)
    with open(os.path.join(folder, "case.txt"), "w") as handle:
        handle.write("cycles %d\nlock_cycle %d\n" % (scenario.stimulus.cycles, lock))
    with open(os.path.join(folder, "l1a_sent.txt"), "w") as handle:
        for slot, (resync, l1a) in sorted(result.sender.sent.items()):
            handle.write("%d %d %d\n" % ((slot - lock) // 9, resync, l1a))
    with open(os.path.join(folder, "throttle.txt"), "w") as handle:
        for slot, value in sorted(result.throttle.items()):
            handle.write("%d %d\n" % ((slot - lock) // 9, value))
    with open(os.path.join(folder, "rdo_words.txt"), "w") as handle:
        for cycle, word, last in port.transfers:
            handle.write("%d %016x %d\n" % (cycle - lock, word, last))


@check
def readout_check_on_a_trace():
    case = run.load_case("smoke")
    case["config"]["l1a_latency"] = 30
    case["crossings"] = 260
    case["l1a"] = {"mode": "list", "crossings": list(range(30, 90)) + [100, 106],
                   "obey_throttle": True, "delay": 2}
    case["resync"] = [40]
    scenario = stimulus.build(case)
    model = chip.run(scenario.stimulus)
    settings = case["l1a"]

    def sender(result):
        result.sender = readout.Sender(result, settings, case["resync"])
        return result.sender

    result, port = readout.simulate(model, scenario.stimulus.cycles, delay=7,
                                    ready=lambda cycle: cycle % 3 != 0, sender=sender)
    assert result.stats.full >= 5 and any(result.throttle.values())
    with tempfile.TemporaryDirectory() as folder:
        write_trace(folder, case, scenario, result, port)
        assert readout_check.main([folder]) == 0

        # One flipped bit in a packet and one throttle sample must both fail
        lines = open(os.path.join(folder, "rdo_words.txt")).read().splitlines()
        cycle, word, last = lines[40].split()
        lines[40] = "%s %016x %s" % (cycle, int(word, 16) ^ 1 << 33, last)
        with open(os.path.join(folder, "rdo_words.txt"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        assert readout_check.main([folder]) == 1
        write_trace(folder, case, scenario, result, port)
        lines = open(os.path.join(folder, "throttle.txt")).read().splitlines()
        crossing, value = lines[60].split()
        lines[60] = "%s %d" % (crossing, 1 - int(value))
        with open(os.path.join(folder, "throttle.txt"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        assert readout_check.main([folder]) == 1
        os.remove(os.path.join(folder, "l1a_sent.txt"))
        assert readout_check.main([folder]) == 1


@check
def chip_core_reset():
    scenario = stimulus.build(run.load_case("smoke"))
    plain = chip.run(scenario.stimulus)
    header = plain.out[0][0]
    assert plain.out[1][0] == header + 1

    # Reset from the second word of the first frame: that word is still sent, nothing after it
    scenario.stimulus.resets.append((header + 1, header + 21))
    model = chip.run(scenario.stimulus)
    assert model.out == [item for item in plain.out if item[0] <= header + 1]
    assert model.stats.events == 0


@check
def readout_reset_edges():
    cfg = Config()
    chip_model = type("ChipRun", (), {"banks": [(0, 0, cfg)], "events": []})()
    first, rest = readout.segments(chip_model, 2000, [(900, 939)])
    assert (first.first, first.last, first.shown) == (0, 899, 900)
    assert (rest.first, rest.last, rest.shown) == (940, 1999, 1999)

    # The L1A sampled on the first reset cycle is ignored, but the throttle and the readout word
    # of that cycle are the segment's own
    result = readout.Readout(first, readout.Port([]))
    result.run(l1as([99, 100]))
    assert len(result.records) == 1 and 900 in result.throttle and not result.throttle[900]
    resets = [(900, 939)]
    assert readout_check.expected_throttle([result], resets, 900) == 0
    assert readout_check.expected_throttle([result], resets, 909) == 1
    assert readout_check.expected_throttle([result], resets, 940) == 1

    words = result.records[0].words
    fails = []
    readout_check.compare_packets([result], [(900, words[0], 0), (901, words[1], 0)], 2000, fails)
    assert len(fails) == 1 and "at cycle 901 while in reset" in fails[0]


# TIME MODE
TIME_CFG = Config.from_dict({"time_mode": 1, "p": 6, "out_count": 128})


def time_cfg(**values):
    cfg = TIME_CFG.copy()
    for name, value in values.items():
        setattr(cfg, name, value)
    cfg.check()
    return cfg


def time_event(cells, cfg, edit=None, bunch=6, tc_counts=None):
    """Sent packets of a time-mode event, edited by edit(lanes) with every CRC word redone."""
    sent = packet.send_event(cells, cfg.p, bunch, cfg.lane_mask, (), tc_counts, cfg)
    lanes = [list(words) for words in sent.lanes]
    if edit is not None:
        edit(lanes)
        for words in lanes:
            words[-1] = packet.crc32(words[:-1])
    return sent, frontend.process_event(lanes, cfg.p, bunch, cfg.lane_mask, cfg=cfg)


def full_time_cells(cfg, seed=3, toa=None):
    return stimulus.make_event({"kind": "full", "seed": seed, "toa": toa} if toa is not None
                               else {"kind": "full", "seed": seed}, cfg).cells


def timed_by_word(result, group):
    """{word: (cells, timed cells)} of the record lanes of one group."""
    table = {}
    for cycle in result.tc_cycles:
        cells = [c for c in cycle.cells if frontend.time_group(c.slot // 2) == group]
        table[cycle.k] = (len(cells), sum(c.timed for c in cells))
    return table


@check
def split_registers():
    cfg = Config()
    assert Config.latency_min == 120
    assert not cfg.write(config.ADDR_LATENCY, 119) and cfg.write(config.ADDR_LATENCY, 120)

    # SPLIT_MODE, a banked scalar with bit 0 only
    assert cfg.split_mode == 0 and cfg.read(config.ADDR_SPLIT_MODE) == 0
    assert cfg.is_banked(config.ADDR_SPLIT_MODE)
    assert cfg.write(config.ADDR_SPLIT_MODE, 0xFFFFFFFF) and cfg.read(config.ADDR_SPLIT_MODE) == 1
    assert cfg.write(config.ADDR_SPLIT_MODE, 2) and cfg.split_mode == 0

    # SPLIT_ATTEN[d], a banked table of 19 entries of 8 bits, reset 8d
    for d in range(19):
        addr = config.ADDR_SPLIT_ATTEN + 4 * d
        assert cfg.is_banked(addr) and cfg.read(addr) == 8 * d
        assert cfg.write(addr, 0xFFFFFF00 | (255 - d)) and cfg.read(addr) == 255 - d
        assert cfg.split_atten[d] == 255 - d
    assert cfg.write(config.ADDR_SPLIT_ATTEN + 2, 7) and cfg.split_atten[0] == 7

    # Unmapped neighbours complete with PSLVERR
    for addr in (0x0134, 0x0138, 0x03FC, config.ADDR_SPLIT_ATTEN + 4 * 19, 0x07FC):
        assert not cfg.is_banked(addr) and not cfg.write(addr, 1), hex(addr)
    assert cfg.is_banked(ADDR_ROW + 4 * 63)

    # Register image, writes from reset and case-file keys
    addresses = Config().addresses()
    assert addresses == sorted(addresses)
    assert config.ADDR_SPLIT_MODE in addresses
    assert [a for a in addresses if 0x0700 <= a < 0x0800] == [0x0700 + 4 * d for d in range(19)]
    atten = [3 * d + 1 for d in range(19)]
    built = Config.from_dict({"split_mode": 1, "split_atten": atten})
    assert built.split_mode == 1 and built.split_atten == atten
    writes = built.writes_from()
    assert writes == [(config.ADDR_SPLIT_MODE, 1)] + [(0x0700 + 4 * d, atten[d]) for d in range(19)]
    copy = Config()
    for addr, data in writes:
        assert copy.write(addr, data)
    assert copy == built
    assert Config.from_dict({"split_atten": {"18": 0}}).split_atten[18] == 0
    for bad in ({"split_mode": 2}, {"split_atten": [0] * 18}, {"split_atten": [256] + [0] * 18},
                {"split_atten": [-1] + [0] * 18}, {"latency": 119}):
        try:
            Config.from_dict(bad)
        except config.RegisterError:
            continue
        raise AssertionError("accepted %s" % bad)


@check
def time_mode_register():
    cfg = Config()
    assert cfg.time_mode == 0 and cfg.read(config.ADDR_TIME_MODE) == 0
    assert cfg.write(config.ADDR_TIME_MODE, 0xFFFFFFFF) and cfg.read(config.ADDR_TIME_MODE) == 1
    assert cfg.write(config.ADDR_TIME_MODE, 2) and cfg.time_mode == 0
    assert config.ADDR_TIME_MODE in cfg.addresses()
    assert Config.from_dict({"time_mode": 1}).writes_from() == [(config.ADDR_TIME_MODE, 1)]

    # Committed at an orbit boundary and carried by each event's epoch
    case = {"config": {"orbit_length": 1024}, "crossings": 1100,
            "changes": [{"crossing": 500, "config": {"time_mode": 1}}],
            "events": [{"kind": "sparse", "seed": 2}], "repeat": True}
    model = chip.run(stimulus.build(case).stimulus)
    frames_on_schedule(model)
    modes = {(e.orbit, e.header.time_mode, e.cfg.time_mode) for e in model.events
             if e.header is not None}
    assert modes == {(0, 0, 0), (1, 1, 1)}, modes
    for event in model.events:
        if event.header is None:
            continue
        assert output.parse_header(event.words[0]).time_mode == event.cfg.time_mode
        records = [output.parse_record(w) for w in event.words[1:] if w]
        timed = [r for r in records if r["time_valid"]]
        if event.cfg.time_mode:
            assert timed and all(r["time"] for r in timed)
        else:
            assert not timed and all(r["time"] == 0 for r in records)


@check
def time_fold_and_fields():
    rng = random.Random(11)
    for _ in range(200):
        words = [rng.getrandbits(64) for _ in range(3)]
        even = odd = 0
        for value in words:
            for bit in range(64):
                if bit % 2:
                    odd ^= value >> bit & 1
                else:
                    even ^= value >> bit & 1
        assert frontend.time_fold(words) == (odd << 1) | even
    assert [frontend.toa_field(lane, slot) for lane in (3, 4, 5) for slot in (0, 1)] == \
        list(range(6))
    assert [frontend.time_group(lane) for lane in (0, 2, 3, 11)] == [0, 0, 1, 3]


@check
def time_lanes_carry_no_records():
    cfg = time_cfg()
    cells = full_time_cells(cfg)
    assert len(cells) == 12 * 2 * (9 * cfg.p - 2)
    sent, result = time_event(cells, cfg)
    assert sent.tc_counts[12:] == [max(sent.tc_counts[3 * g:3 * g + 3]) for g in range(4)]
    assert result.flags & frontend.FLAGS_LANE_FAULTS == 0 and result.error_lanes == 0
    assert len(result.cells) == len(cells)
    assert all(cell.slot < 24 for cell in result.cells)
    for lane in range(12, 16):
        state = result.lanes[lane]
        assert state.dropped == 0 and state.disagreements == 0 and state.time_check == 0
        for k in range(1, sent.tc_counts[lane] + 1):
            assert state.words[k] >> 60 & 3 == k % 4
    # Every cell with a nonzero ToA is timed, with its own ToA
    assert sorted((c.row, c.phi, c.layer, c.e, c.toa, c.timed) for c in result.cells) == \
        sorted((c.row, c.phi, c.layer, c.e, c.toa, c.toa != 0) for c in cells)


@check
def timed_rule():
    cfg = time_cfg()
    cells = [stimulus.make_cell(5, 10, 3, 400, 0, toa=0), stimulus.make_cell(5, 11, 3, 400, 0,
                                                                          toa=1),
             stimulus.make_cell(6, 12, 4, 300, 1, toa=1023)]
    _, result = time_event(cells, cfg)
    assert sorted((c.toa, c.timed) for c in result.cells) == [(0, False), (1, True),
                                                              (1023, True)]

    # A masked time lane leaves its group untimed and checks nothing
    many = full_time_cells(cfg, toa=7)
    _, result = time_event(many, time_cfg(lane_mask=0xFFFF & ~(1 << 13)))
    for cell in result.cells:
        assert cell.timed == (frontend.time_group(cell.slot // 2) != 1)
    assert result.lanes[13].time_check == 0 and result.error_lanes == 0

    # Words past the time lane's own TC count are untimed
    counts = [52] * 12 + [52, 30, 52, 52]
    _, result = time_event(many, cfg, tc_counts=counts)
    assert result.error_lanes == 0
    for k, (total, timed) in timed_by_word(result, 1).items():
        assert timed == (total if k <= 30 else 0), (k, total, timed)

    # With time mode clear nothing is timed, whatever the cells carry
    plain = Config.from_dict({"p": 6})
    _, result, clusters = through_model(list(many), plain)
    assert not any(cell.timed for cell in result.cells)
    assert all(s.Et == 0 and s.Ett == 0 for s in clusters.sums)


@check
def pairing_check_index():
    cfg = time_cfg()
    cells = full_time_cells(cfg, toa=100)

    def corrupt(lanes):
        lanes[14][9] ^= 1 << 60

    _, result = time_event(cells, cfg, corrupt)
    assert result.lanes[14].time_check == 1 and result.error_lanes == 1 << 14
    assert result.flags & frontend.FLAGS_LANE_FAULTS == 0
    for k, (total, timed) in timed_by_word(result, 2).items():
        assert timed == (total if k < 9 else 0), (k, total, timed)
    for group in (0, 1, 3):
        assert all(t == n for n, t in timed_by_word(result, group).values())

    # A second failure in the same event counts nothing more
    def twice(lanes):
        lanes[14][9] ^= 1 << 60
        lanes[14][20] ^= 1 << 61

    _, again = time_event(cells, cfg, twice)
    assert again.lanes[14].time_check == 1

    # An index error on a masked time lane is not checked
    _, masked = time_event(cells, time_cfg(lane_mask=0xBFFF), corrupt)
    assert masked.lanes[14].time_check == 0 and masked.error_lanes == 0


@check
def pairing_check_fold():
    cfg = time_cfg()
    cells = full_time_cells(cfg, toa=100)

    def fold(lanes):
        lanes[12][12] ^= 1 << 62

    _, result = time_event(cells, cfg, fold)
    assert result.lanes[12].time_check == 1 and result.error_lanes == 1 << 12
    for k, (total, timed) in timed_by_word(result, 0).items():
        assert timed == (total if k < 12 else 0)

    # One record lane masked: the fold is not checked, the index still is, the group stays timed
    masked = time_cfg(lane_mask=0xFFFD)
    masked_cells = full_time_cells(masked, toa=100)
    _, result = time_event(masked_cells, masked, fold)
    assert result.lanes[12].time_check == 0 and result.error_lanes == 0
    assert all(t == n for n, t in timed_by_word(result, 0).values())

    def index(lanes):
        lanes[12][12] ^= 1 << 61

    _, result = time_event(masked_cells, masked, index)
    assert result.lanes[12].time_check == 1

    # The fold covers tower and idle words of a record lane past its TC section
    counts = [52, 20, 52] + [52] * 9 + [52] * 4
    _, result = time_event(cells[:1100], cfg, tc_counts=counts)
    assert result.error_lanes == 0 and result.lanes[12].time_check == 0


@check
def lost_word_untimes_group():
    case = {"config": {"time_mode": 1, "p": 6, "out_count": 128}, "crossings": 40,
            "events": [{"kind": "full", "seed": s, "toa": 9} for s in (1, 2, 3, 4, 5)],
            "faults": [{"event": 1, "lane": 12, "kind": "skip", "word": 20},
                       {"event": 2, "lane": 4, "kind": "skip", "word": 20},
                       {"event": 3, "lane": 15, "kind": "time_short", "word": 30},
                       {"event": 4, "lane": 13, "kind": "toa_word", "word": 9,
                        "bits": 1 << 63}]}
    scenario = stimulus.build(case)
    assert [f["kind"] for f in scenario.faults] == ["skip", "skip"]
    model = chip.run(scenario.stimulus)
    events = model.events
    assert events[0].header.error_lanes == 0 and events[0].header.time_mode == 1
    assert all(c.timed for c in events[0].result.cells)

    # A word lost on time lane 12: index check fails at word 20, then its CRC
    assert events[1].header.error_lanes == 1 << 12
    assert timed_by_word(events[1].result, 0)[19][1] > 0
    assert timed_by_word(events[1].result, 0)[20][1] == 0
    # A word lost on record lane 4 fails the fold of group 1 at word 20
    assert events[2].header.error_lanes & (1 << 13)
    # The two-bit fold of a slipped word matches by chance, so the failure comes within 4 words
    assert events[2].result.lanes[13].time_check == 1
    failed = events[2].front.failed[1]
    assert 20 <= failed < 24, failed
    assert all(t == 0 for k, (n, t) in timed_by_word(events[2].result, 1).items() if k >= failed)
    assert timed_by_word(events[2].result, 1)[failed - 1][1] > 0
    # A short time lane: no check fails, later words untimed
    assert events[3].header.error_lanes == 0
    short = timed_by_word(events[3].result, 3)
    assert all(t == (n if k <= 30 else 0) for k, (n, t) in short.items())
    # A corrupted fold on time lane 13
    assert events[4].header.error_lanes == 1 << 13
    assert model.stats.time_checks == [0] * 12 + [1, 2, 0, 0]
    assert model.read_stat(config.ADDR_LANE_STAT + 0x20 * 13 + 4 * 7) == 2
    assert model.read_stat(config.ADDR_LANE_STAT + 4 * 7) == 0


@check
def time_sums_and_arithmetic():
    cells = [stimulus.make_cell(5, 5, 1, 100, toa=10), stimulus.make_cell(5, 6, 1, 50, toa=0),
             stimulus.make_cell(6, 5, 1, 30, toa=1023)]
    for cell in cells:
        frontend.calibrate(cell, Config())
        cell.timed = cell.toa != 0
    sums = cluster.accumulate(cells, [0, 0, 0], 1)[0]
    assert (sums.E, sums.Et, sums.Ett) == (180, 130, 100 * 10 + 30 * 1023)
    assert props.cluster_time(0, 0) == 0 and props.time_reference(0, 0) == 0
    for energy in (1, 2, 3, 255, 256, 65535, (1 << 29) - 1):
        for toa in (1, 2, 511, 1022, 1023):
            assert props.cluster_time(energy, energy * toa) == toa << 6, (energy, toa)
    # The largest sums stay below the limit, so nothing is limited
    assert props.cluster_time((1 << 29) - 1, ((1 << 29) - 1) * 1023) == 1023 << 6
    rng = random.Random(17)
    for _ in range(5000):
        et = rng.randint(1, (1 << rng.randint(1, 29)) - 1)
        ett = rng.randint(et, et * 1023)
        got = props.cluster_time(et, ett)
        assert abs(got - props.time_exact(et, ett)) <= 1, (et, ett)
        assert abs(got - props.time_reference(et, ett)) <= 1, (et, ett)
        assert ett * (1 << props.TIME_K) >> (et.bit_length() - 1) < 1 << 25

    # Record fields: lane 0 bit 55 and lane 3 bits 15:0, both zero with time mode clear
    sums.count, sums.first, sums.last = 3, 1, 1
    on = output.parse_record(output.cluster_record(4, sums, TIME_CFG))
    off = output.parse_record(output.cluster_record(4, sums, Config()))
    assert on["time_valid"] == 1 and on["time"] == props.cluster_time(130, 31690)
    assert off["time_valid"] == 0 and off["time"] == 0
    assert output.cluster_record(4, sums, TIME_CFG) >> 55 & 1 == 1
    assert output.cluster_record(4, sums, TIME_CFG) >> 192 & 0xFFFF == on["time"]
    untimed = cluster.ClusterSums(E=10, Ex=10, Ex2=10, count=1)
    assert output.parse_record(output.cluster_record(0, untimed, TIME_CFG))["time_valid"] == 0


@check
def time_lane_lost_mid_event():
    case = {"config": {"time_mode": 1, "p": 6, "out_count": 128}, "crossings": 30,
            "events": [{"kind": "full", "seed": 6, "toa": [1, 1023]}] * 3,
            "faults": [{"event": 1, "lane": 14, "kind": "down", "word": 25, "cycles": 3}]}
    model = chip.run(stimulus.build(case).stimulus)
    event = model.events[1]
    assert event.result.lanes[14].lost_at == 25 and event.result.lanes[14].time_check == 0
    assert event.header.error_lanes == 1 << 14 and event.header.flags & frontend.FLAG_ALIGN
    assert all(t == (n if k < 25 else 0) for k, (n, t) in timed_by_word(event.result, 2).items())
    assert all(t == n for n, t in timed_by_word(event.result, 1).values())
    # Clusters keep Et <= E, and T lies within the ToA range of their timed cells
    for sums in event.clusters.sums:
        assert sums.Et <= sums.E
        if sums.Et:
            assert 64 <= props.cluster_time(sums.Et, sums.Ett) <= 1023 * 64


@check
def fold_stops_after_vote_loss():
    cfg = time_cfg()
    cells = full_time_cells(cfg, toa=50)
    garbage = packet.word(packet.tc_record(1, 63, 5, 0, 100), packet.tc_record(1, 63, 6, 0, 100))

    def edit(lanes):
        # Four disagreeing words with a matching fold, then words that would fail it
        for k in range(10, 14):
            lanes[7][k] = garbage
        for k in range(10, 30):
            if k >= 14:
                lanes[7][k] ^= 1
            fold = frontend.time_fold([lanes[lane][k] for lane in (6, 7, 8)])
            lanes[14][k] = (lanes[14][k] & ((1 << 62) - 1)) | (fold << 62) if k < 14 \
                else lanes[14][k]

    _, result = time_event(cells, cfg, edit)
    assert result.lanes[7].disagreements == frontend.DISAGREE_LIMIT
    assert result.lanes[7].lost_at == 14
    assert result.lanes[14].time_check == 0 and result.error_lanes == 1 << 7
    assert all(t == n for n, t in timed_by_word(result, 2).values())


# SPLIT MODE
# Tables as the specification prints them (Seeds, Cluster assignment)
SPEC_LOG2_FRAC = [
    0, 0, 1, 1, 1, 2, 2, 2, 3, 3, 3, 4, 4, 4, 5, 5,
    5, 5, 6, 6, 6, 7, 7, 7, 7, 8, 8, 8, 8, 9, 9, 9,
    9, 10, 10, 10, 10, 11, 11, 11, 11, 11, 12, 12, 12, 12, 13, 13,
    13, 13, 13, 14, 14, 14, 14, 14, 15, 15, 15, 15, 15, 15, 16, 16]
SPEC_F = [
    128, 131, 134, 136, 139, 142, 145, 147, 150, 153, 155, 158, 161, 163, 166, 168,
    171, 173, 176, 178, 180, 183, 185, 187, 189, 191, 193, 195, 197, 199, 201, 203,
    205, 207, 208, 210, 212, 213, 215, 216, 218, 219, 220, 222, 223, 224, 225, 226,
    228, 229, 230, 231, 232, 233, 233, 234, 235, 236, 237, 238, 238, 239, 240, 240,
    241, 242, 242, 243, 243, 244, 244, 245, 245, 246, 246, 246, 247, 247, 248, 248,
    248, 249, 249, 249, 249, 250, 250, 250, 250, 251, 251, 251, 251, 252, 252, 252,
    252, 252, 252, 253, 253, 253, 253, 253, 253, 253, 253, 254, 254, 254, 254, 254,
    254, 254, 254, 254, 254, 254, 254, 255, 255, 255, 255, 255, 255, 255, 255, 255]
SPLIT_CFG = {"split_mode": 1, "p": 6, "out_count": 53}


def spec_weights(values):
    """G of the specification for an array of smoothed values, computed in NumPy."""
    values = np.asarray(values, dtype=np.int64)
    n = np.zeros_like(values)
    for bit in range(1, 23):
        n = np.where(values >> bit != 0, bit, n)
    m = ((values << 6) >> n) & 63
    weights = 16 * n + np.asarray(SPEC_LOG2_FRAC, dtype=np.int64)[m]
    return np.where(values <= 1, 0, weights)


def spec_fraction(d):
    if d >= 128:
        return 256
    if d <= -128:
        return 0
    return SPEC_F[d] if d >= 0 else 256 - SPEC_F[-d]


@check
def split_seed_weight():
    assert split.LOG2_FRAC == SPEC_LOG2_FRAC
    for m in range(64):
        # m = 46 gives 12.5018, the nearest to a half
        exact = 16 * math.log2(1 + m / 64)
        assert abs(exact % 1 - 0.5) > 0.001 and SPEC_LOG2_FRAC[m] == math.floor(exact + 0.5)
    assert split.seed_weight(0) == split.seed_weight(1) == 0

    # Every A from 2 to 2^22 - 1, the model's scalar G against the formula in NumPy
    values = np.arange(2, 1 << 22, dtype=np.int64)
    weights = spec_weights(values)
    assert weights.max() == 352 and weights.min() == 16
    model = np.fromiter((split.seed_weight(a) for a in range(2, 1 << 22)), dtype=np.int64,
                        count=len(values))
    assert np.array_equal(model, weights), int(values[np.argmax(model != weights)])
    error = np.abs(weights / 16 - np.log2(values))
    worst = int(np.argmax(error))
    print("     G: worst |G/16 - log2 A| = %.5f at A = %d (bound 0.06)"
          % (error[worst], values[worst]))
    assert error[worst] <= 0.06


@check
def split_fraction_table():
    assert split.F_TABLE == SPEC_F
    for d in range(128):
        exact = 256 / (1 + 2 ** (-d / 16))
        assert abs(exact % 1 - 0.5) > 0.005 and SPEC_F[d] == math.floor(exact + 0.5)
    for d in range(-700, 701):
        assert split.fraction(d) == spec_fraction(d), d
        if -128 < d < 128:
            assert split.fraction(d) + split.fraction(-d) == 256
    assert [split.fraction(d) for d in (-128, -127, -1, 0, 1, 127, 128)] == \
        [0, 1, 125, 128, 131, 255, 256]

    # E1 + E2 = E, and the accuracy bound over every 16-bit E and every D of the table
    for e in list(range(0, 300)) + [65535, 65200, 65199, 32767, 1000, 1001]:
        for f in range(257):
            e1, e2 = split.parts(e, f)
            assert e1 + e2 == e and 0 <= e1 <= e and e1 == (e * f + 128) // 256
    energies = np.arange(1, 1 << 16, dtype=np.int64)
    worst = (0.0, 0, 0)
    for d in range(-127, 128):
        e1 = (energies * spec_fraction(d) + 128) >> 8
        ratio = np.abs(e1 - energies / (1 + 2.0 ** (-d / 16))) / (energies / 512 + 1)
        index = int(np.argmax(ratio))
        if ratio[index] > worst[0]:
            worst = (float(ratio[index]), int(energies[index]), d)
    print("     E1 over every E < 2^16 and |D| < 128: worst error / (E/512 + 1) = %.4f at E = %d,"
          " D = %d" % worst)
    assert worst[0] <= 1


def spec_parts(cell, seeds, weights, cfg, atten):
    """The parts of a cell by the rule of the specification, from its candidates."""
    candidates = []
    for index, (row, phi) in enumerate(seeds):
        drow, dphi = cell.row - row, cell.phi - phi
        distance = drow * drow + dphi * dphi
        if abs(drow) <= 3 and abs(dphi) <= 3 and distance <= cfg.r2[cell.layer]:
            candidates.append((distance, index))
    candidates.sort()
    if not candidates:
        return [], None
    if len(candidates) == 1 or not cfg.split_mode:
        return [(candidates[0][1], cell.E)], None
    (d1, s1), (d2, s2) = candidates[:2]
    d = (weights[s1] - atten[d1]) - (weights[s2] - atten[d2])
    e1 = (cell.E * spec_fraction(d) + 128) >> 8
    e2 = cell.E - e1
    members = [(s1, e1)] if e1 or cell.E == 0 else []
    members += [(s2, e2)] if e2 else []
    return members, d


def split_events(rng, count):
    """Split-mode events of overlapping showers with varied ratios, gains and tables."""
    for trial in range(count):
        values = dict(SPLIT_CFG)
        if trial % 3 == 1:
            values["gain"] = [rng.choice((256, 1024, 4095)) for _ in range(47)]
            values["type_weight"] = [rng.choice((64, 128, 255)) for _ in range(4)]
        if trial % 4 == 2:
            values["split_atten"] = [rng.randrange(256) for _ in range(19)]
        elif trial % 4 == 3:
            values["split_atten"] = [0] * 19
        cfg = Config.from_dict(values)
        spec = {"kind": "overlap", "seed": 1000 + trial, "ratio": rng.choice((1, 0.7, 0.5, 0.3)),
                "falloff": rng.choice((2, 3)), "peak": rng.choice((800, 1023)),
                "equidistant": trial % 5 == 0}
        if trial % 2:
            spec["separation"] = [[rng.randrange(4), rng.randrange(-3, 4)] for _ in range(6)]
        cells = stimulus.make_event(spec, cfg).cells
        yield cfg, through_model(cells, cfg)


@check
def split_parts_against_rule():
    rng = random.Random(77)
    shared = []
    events = 0
    while len(shared) < 20000:
        for cfg, (_, result, clusters) in split_events(rng, 40):
            events += 1
            assert result.flags & frontend.FLAGS_LANE_FAULTS == 0
            smoothed = cluster.smooth(cluster.histogram(clusters.cells, cfg), cfg)
            weights = spec_weights([int(smoothed[row, phi]) for row, phi in clusters.seeds])
            assert clusters.weights == [int(w) for w in weights]
            stored = [word.stored for word in clusters.words for _ in word.cells]
            for cell, parts, kept in zip(clusters.cells, clusters.parts, stored):
                expected, d = spec_parts(cell, clusters.seeds, clusters.weights, cfg,
                                         cfg.split_atten)
                if not kept:
                    expected = []
                assert parts == expected, (cell, parts, expected)
                assert len(parts) <= 2 and sum(e for _, e in parts) == (cell.E if parts else 0)
                if len(parts) == 2:
                    assert parts[0][0] != parts[1][0]
                    shared.append((cell.E, d, parts[0][1]))
            split_event_invariants(clusters)
    energies = np.array([e for e, _, _ in shared], dtype=np.float64)
    d = np.array([d for _, d, _ in shared], dtype=np.float64)
    e1 = np.array([e1 for _, _, e1 in shared], dtype=np.float64)
    ratio = np.abs(e1 - energies / (1 + 2.0 ** (-d / 16))) / (energies / 512 + 1)
    worst = int(np.argmax(ratio))
    print("     %d shared cells from %d events (E %d to %d, D %d to %d): worst error / (E/512 + 1)"
          " = %.4f at E = %d, D = %d" % (len(shared), events, energies.min(), energies.max(),
                                         d.min(), d.max(), ratio[worst], energies[worst],
                                         d[worst]))
    assert ratio[worst] <= 1


def split_event_invariants(clusters):
    """Energy invariant, members and shared counts of one split-mode event."""
    assert sum(s.E for s in clusters.sums) + clusters.unclustered == clusters.total
    assert clusters.total == sum(cell.E for cell in clusters.cells)
    assert sum(s.count for s in clusters.sums) == sum(len(p) for p in clusters.parts)
    shared = [0] * len(clusters.seeds)
    for parts in clusters.parts:
        if len(parts) == 2:
            for index, _ in parts:
                shared[index] += 1
    assert [s.shared for s in clusters.sums] == [min(n, 127) for n in shared]
    assert clusters.ids == [p[0][0] if p else -1 for p in clusters.parts]
    assert clusters.unclustered == sum(c.E for c, p in zip(clusters.cells, clusters.parts) if not p)


@check
def split_clear_is_one_cluster_per_cell():
    rng = random.Random(78)
    kinds = ("overlap", "showers", "sparse", "full", "equidistant", "seed_rows", "mixed")
    for trial in range(60):
        values = {"p": rng.choice((6, 12)), "seed_threshold": rng.choice((16, 64))}
        if trial % 2:
            values["split_atten"] = [rng.randrange(256) for _ in range(19)]
        cfg = Config.from_dict(values)
        spec = {"kind": kinds[trial % len(kinds)], "seed": 2000 + trial}
        cells = stimulus.make_event(spec, cfg).cells
        _, result, clusters = through_model(cells, cfg)
        event_invariants(cells, cfg, result, clusters)
        ids = []
        for word in clusters.words:
            if word.stored:
                ids += cluster.assign(word.cells, word.pair, clusters.seeds, cfg)
            else:
                ids += [-1] * len(word.cells)
        assert clusters.ids == ids
        assert clusters.parts == [[(i, c.E)] if i >= 0 else [] for c, i in zip(clusters.cells, ids)]
        assert clusters.sums == cluster.accumulate(clusters.cells, ids, len(clusters.seeds))
        assert all(s.shared == 0 for s in clusters.sums)
        # One-cluster invariant: cell counts add up to the clustered cells
        assert sum(s.count for s in clusters.sums) == sum(1 for i in ids if i >= 0)

        # The same event in split mode keeps its seeds, weights and unclustered cells
        split_cfg = cfg.copy()
        split_cfg.split_mode = 1
        _, _, shared = through_model(stimulus.make_event(spec, split_cfg).cells, split_cfg)
        assert shared.seeds == clusters.seeds and shared.weights == clusters.weights
        assert shared.unclustered == clusters.unclustered and shared.total == clusters.total
        assert [bool(p) for p in shared.parts] == [i >= 0 for i in ids]
        assert [p[0][0] for p in shared.parts if len(p) == 2] == \
            [i for i, p in zip(ids, shared.parts) if len(p) == 2]
        split_event_invariants(shared)


@check
def split_equidistant_halves():
    cfg = Config.from_dict(SPLIT_CFG)
    for seed in range(4):
        cells = stimulus.make_event({"kind": "overlap", "seed": seed, "separation": [],
                                     "equidistant": True}, cfg).cells
        _, _, clusters = through_model(cells, cfg)
        (row, phi), (row2, phi2) = clusters.seeds
        assert row == row2 and phi2 == phi + 4
        assert clusters.weights[0] == clusters.weights[1]
        middle = [(c, p) for c, p in zip(clusters.cells, clusters.parts)
                  if (c.row, c.phi, c.layer, c.e) == (row, phi + 2, 0, 101)]
        assert len(middle) == 1 and middle[0][1] == [(0, 51), (1, 50)]

    # D at and around the table's ends: the whole cell to one seed, s2 included
    seeds = [(10, 10), (10, 13)]
    cell = frontend.calibrate(stimulus.make_cell(10, 11, 0, 1000), cfg)
    for d, expected in ((128, [(0, 1000)]), (127, [(0, 996), (1, 4)]), (0, [(0, 500), (1, 500)]),
                        (-127, [(0, 4), (1, 996)]), (-128, [(1, 1000)])):
        # d1 = 1 and d2 = 4 at the reset table differ by 24 in attenuation
        weights = [200, 200 - d + 24]
        parts = cluster.assign_parts([cell], 10, seeds, weights, cfg)[0]
        assert parts == expected, (d, parts)
    zero = frontend.calibrate(stimulus.make_cell(10, 11, 0, 0), cfg)
    assert cluster.assign_parts([zero], 10, seeds, [200, 200], cfg)[0] == [(0, 0)]
    assert cluster.assign_parts([zero], 10, seeds, [0, 352], cfg)[0] == [(0, 0)]


@check
def split_header_and_record_fields():
    header = output.FrameHeader(1, 24, 4095, 0xFFFF, 128, 0x3FF, 7, 128, 128, 128, 10, 2, 3,
                                0xFFFF, 0xFFFF, time_mode=1, split_mode=0)
    for split_mode in (0, 1):
        for time_mode in (0, 1):
            header.split_mode, header.time_mode = split_mode, time_mode
            value = output.header_word(header)
            assert output.parse_header(value) == header
            assert (value >> 49) & 1 == split_mode and (value >> 48) & 1 == time_mode
    header.split_mode = 0
    clear = output.header_word(header)
    header.split_mode = 1
    assert output.header_word(header) ^ clear == 1 << 49

    cells = [frontend.calibrate(stimulus.make_cell(5, 7, 3, 900), Config())]
    cfg = Config.from_dict({"split_mode": 1})
    for count in (0, 1, 100, 127, 128, 300):
        sums = cluster.accumulate(cells, [0], 1)[0]
        plain = output.cluster_record(5, sums, cfg)
        sums.shared = count
        value = output.cluster_record(5, sums, cfg)
        record = output.parse_record(value)
        assert record["shared"] == min(count, 127) and record["count"] == 1
        assert value ^ plain == min(count, 127) << 48
        assert output.cluster_record(5, sums, Config()) == plain

    # Saturation of the count in the sums
    total = cluster.ClusterSums()
    for _ in range(130):
        cluster.add_part(total, cells[0], 1, True)
    assert total.shared == 127 and total.count == 130


@check
def split_mode_in_frames_and_readout():
    case = {"config": {"orbit_length": 1024, "out_count": 53, "l1a_latency": 30},
            "crossings": 1150,
            "changes": [{"crossing": 500, "config": {"split_mode": 1}}],
            "events": [{"kind": "overlap", "seed": 3, "ratio": 1}, {"kind": "mixed", "seed": 4}],
            "repeat": True}
    scenario = stimulus.build(case)
    model = chip.run(scenario.stimulus)
    frames_on_schedule(model)
    modes = {(e.orbit, e.header.split_mode, e.cfg.split_mode) for e in model.events
             if e.header is not None}
    assert modes == {(0, 0, 0), (1, 1, 1)}, modes
    shared_records = 0
    for event in model.events:
        if event.header is None:
            continue
        assert output.parse_header(event.words[0]).split_mode == event.cfg.split_mode
        for slot, value in enumerate(event.words[1:]):
            if not value:
                continue
            record = output.parse_record(value)
            sums = event.clusters.sums[record["id"]]
            assert record["shared"] == (sums.shared if event.cfg.split_mode else 0)
            shared_records += record["shared"] > 0
        if not event.cfg.split_mode:
            assert all(len(p) <= 1 for p in event.clusters.parts)
    assert shared_records > 50

    # Full readout records carry the frame words unchanged
    lock = scenario.lock_cycle
    slots = {lock + 9 * crossing: (0, 1) for crossing in range(1024 + 30, 1024 + 120)}
    result, _ = readout.simulate(model, scenario.stimulus.cycles, slots)
    by_seq = {event.seq: event for event in model.events}
    full = 0
    for record in result.records:
        if record.full:
            event = by_seq[record.event.seq]
            sent = len(event.selection.sent)
            lanes = [lane for value in event.words[:1 + sent]
                     for lane in output.word_to_lanes(value)]
            assert record.words[2:2 + len(lanes)] == lanes
            full += event.cfg.split_mode
    assert full >= 5


def main():
    passed = failed = 0
    for function in CHECKS:
        try:
            function()
            passed += 1
            print("ok   %s" % function.__name__)
        except Exception:
            failed += 1
            print("FAIL %s" % function.__name__)
            traceback.print_exc()
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
