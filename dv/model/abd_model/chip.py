from bisect import bisect_right
from collections import defaultdict, deque
from dataclasses import dataclass, field

from . import cluster, frontend, output
from .config import ADDR_CHIP_STAT, ADDR_COMMIT, ADDR_LANE_STAT, ADDR_STAT_CLEAR, Config, LANES

CYCLES_PER_BX = 9
DESKEW_DEPTH = 32
ARRIVE_MIN = 2
VOTE_DELAY = 5              # the vote is known this many cycles after the judged word is read
LANE_STAT_WORDS = 7         # words, packets, header, CRC, losses, dropped, status
STAT_WORDS, STAT_PACKETS, STAT_HEADER, STAT_CRC, STAT_LOSSES, STAT_DROPPED, STAT_STATUS = range(7)
STATUS_ALIGNED = 1
STATUS_USABLE = 2
SEQ_MASK = 0xFFFF
EVENT_COUNT_MASK = 0xFFFFFF


@dataclass
class Stimulus:
    cycles: int                                     # cycle 0 is the first with rst low
    fc: dict = field(default_factory=dict)          # cycle -> (bc0, l1a, resync) with s_fc_valid
    lanes: list = field(default_factory=lambda: [dict() for _ in range(LANES)])  # cycle -> word
    apb: list = field(default_factory=list)         # (core cycle, byte address, data)
    resets: list = field(default_factory=list)      # (first, last) cycles with rst high
    probes: list = field(default_factory=list)      # (cycle, byte address) of statistic reads


@dataclass
class Event:
    seq: int
    bunch: int
    orbit: int
    epoch: int
    cfg: Config
    start: int                                      # T(b), the read cycle of word 0
    crossing: int = 0                               # crossings since the lock
    front: frontend.EventFrontend = None
    result: frontend.FrontendResult = None
    clusters: cluster.EventClusters = None
    selection: output.Selection = None
    header: output.FrameHeader = None
    words: list = None

    @property
    def p(self):
        return self.cfg.p

    @property
    def frame(self):
        return self.start + 9 * self.cfg.p - 1 + self.cfg.latency

    @property
    def frame_end(self):
        return self.frame + 9 * self.cfg.p - 1


def is_bc0_header(value):
    return (value >> 56) & 0xFF == frontend.HEADER_MARKER and (value >> 55) & 1


class Lane:
    """Deskew FIFO and alignment of one lane."""

    def __init__(self):
        self.fifo = deque()
        self.aligned = False
        self.holding = False

    def flush(self):
        # Words already queued are dropped on a loss; hunting looks only at later arrivals
        self.fifo.clear()
        self.aligned = False
        self.holding = False

    def arrive(self, cycle, value):
        """Returns True when an aligned lane overflows."""
        # Overflow is more than 32 words queued after this cycle's read and arrival
        if self.aligned:
            self.fifo.append((cycle, value))
            return len(self.fifo) > DESKEW_DEPTH
        if not self.holding:
            if is_bc0_header(value):
                self.fifo.append((cycle, value))
                self.holding = True
            return False
        self.fifo.append((cycle, value))
        if len(self.fifo) > DESKEW_DEPTH:
            self.flush()
        return False

    def read(self, cycle):
        # A word that arrived less than two cycles ago is not yet readable. A valid-low cycle
        # only shortens the queue, so a slip shows as an empty read only at a skew of 2.
        if self.fifo and self.fifo[0][0] <= cycle - ARRIVE_MIN:
            return self.fifo.popleft()[1]
        return None

    def try_align(self, cycle):
        if self.holding and self.fifo[0][0] <= cycle - ARRIVE_MIN:
            self.aligned = True
            self.holding = False
            return self.fifo.popleft()[1]
        return None


@dataclass
class VoteWindow:
    """The cycles of a vote loss from the judged read to the cycle on which the vote is known.

    A lane declared misaligned hunts from its judged read on, so the lane's own reads here
    change neither the frames nor the hunt. The FIFO as it stood at the judged read is read on,
    to find what the lane meets while the vote is pending: its own loss (an empty read or a
    failed word 0 check), which is when the vote's loss is counted, and the BC0 headers that
    arrive. It cannot overflow, because it takes at most one word and gives one on every cycle.
    """
    lane: int
    seq: int
    judged: int                                     # cycle of the judged read
    queued: deque
    empty_read: int = None                          # cycle of the lane's own empty read
    failed_header: int = None                       # cycle of the lane's own failed word 0
    headers: list = field(default_factory=list)     # arrival cycles of BC0 headers

    @property
    def known(self):
        return self.judged + VOTE_DELAY

    @property
    def self_loss(self):
        losses = [cycle for cycle in (self.empty_read, self.failed_header) if cycle is not None]
        return min(losses) if losses else None

    @property
    def counted(self):
        """Cycle on which the vote's loss is counted and shown."""
        return self.self_loss if self.self_loss is not None else self.known

    def pending(self, cycle):
        return self.judged < cycle <= self.known

    def read(self, cycle, index=None, event=None):
        if self.self_loss is not None or not self.pending(cycle):
            return
        if self.queued and self.queued[0][0] <= cycle - ARRIVE_MIN:
            value = self.queued.popleft()[1]
            if index == 0 and not frontend.header_good(value, event.bunch, event.p):
                self.failed_header = cycle
        else:
            self.empty_read = cycle

    def arrive(self, cycle, value):
        if not self.judged <= cycle <= self.known:
            return
        if is_bc0_header(value):
            self.headers.append(cycle)
        self.queued.append((cycle, value))


# The old orbit's last slot end is counted from its own gap, which equals the spec's e when
# that orbit started at bunch 0
def transition_gap(old, new, old_length, last_end):
    """Smallest g with 9 * (ORBIT_LENGTH_old - e + g + P_new) + L_new >= 9 * P_old + L_old."""
    gap = 0
    while 9 * (old_length - last_end + gap + new.p) + new.latency < 9 * old.p + old.latency:
        gap += 1
    return gap


def slot_starts(orbit_length, p, gap=0):
    starts = []
    bunch = gap
    while bunch + p <= orbit_length:
        starts.append(bunch)
        bunch += p
    return starts


@dataclass
class Stats:
    bc0_errors: int = 0
    spacing_errors: int = 0
    events: int = 0
    seed_cap: int = 0
    window_cap: int = 0
    q_cap: int = 0
    truncated: int = 0
    tower_overflow: int = 0
    header_errors: list = field(default_factory=lambda: [0] * LANES)
    crc_errors: list = field(default_factory=lambda: [0] * LANES)
    alignment_losses: list = field(default_factory=lambda: [0] * LANES)
    dropped: list = field(default_factory=lambda: [0] * LANES)
    time_checks: list = field(default_factory=lambda: [0] * LANES)


class Chip:
    def __init__(self):
        self.out = []           # (cycle, 256-bit word, sof)
        self.events = []
        self.apb_results = []   # (cycle, address, data, accepted)
        self.orbits = []        # (orbit, cycle of bunch 0, gap, epoch)
        self.banks = []         # (cycle of bunch 0, orbit, active Config)
        self.stat_reads = []    # (cycle, address, value) of the stimulus probes
        self.vote_windows = []
        self.lane_history = {}  # (lane, LANE_STAT index) -> [(cycle, value)] as the chip shows it
        self.reset()

    def reset(self):
        self.active = Config()
        self.shadow = Config()
        self.epoch = 0
        self.pending = False
        self.busy_until = -1
        self.phase0 = None
        self.locked = False
        self.bunch = 0
        self.orbit = 0
        self.orbit_length = self.active.orbit_length
        self.starts = set()
        self.last_end = 0
        self.seq = 0
        self.crossings = 0
        self.event_count = 0
        self.lanes = [Lane() for _ in range(LANES)]
        self.reading = None
        self.release_last = None    # last cycle of clu's release, shared by consecutive events
        self.flight = []
        self.stats = Stats()
        self.read_index = (None, None)
        self.shown = [[0] * LANE_STAT_WORDS for _ in range(LANES)]
        self.later = defaultdict(list)

    # CONFIGURATION
    def apb_write(self, cycle, addr, data):
        addr &= 0xFFFC
        accepted = True
        blocked = self.pending or cycle <= self.busy_until
        if addr == ADDR_COMMIT:
            if blocked:
                accepted = False
            elif data & 1:
                if self.locked:
                    self.pending = True
                else:
                    # An immediate commit swaps the banks like one at an orbit boundary
                    self.active = self.shadow.copy()
                    self.epoch ^= 1
        elif addr == ADDR_STAT_CLEAR:
            if data & 1:
                self.stats = Stats()
                self.clear_shown(cycle)
        elif self.shadow.is_banked(addr):
            accepted = not blocked and self.shadow.write(addr, data)
        else:
            accepted = False
        self.apb_results.append((cycle, addr, data, accepted))

    # FAST CONTROL AND SCHEDULE
    def start_orbit(self, cycle):
        gap = 0
        if self.pending:
            old = self.active
            new = self.shadow.copy()
            gap = transition_gap(old, new, self.orbit_length, self.last_end)
            self.active = new
            self.epoch ^= 1
            self.pending = False
            self.busy_until = max([event.frame_end for event in self.flight] + [cycle])
        self.orbit_length = self.active.orbit_length
        starts = slot_starts(self.orbit_length, self.active.p, gap)
        self.starts = set(starts)
        self.last_end = starts[-1] + self.active.p if starts else gap
        self.orbits.append((self.orbit, cycle, gap, self.epoch))
        self.banks.append((cycle, self.orbit, self.active))

    def crossing(self, cycle, valid, bc0, l1a, resync):
        if not self.locked:
            if not (valid and bc0):
                return
            # The locking crossing is bunch 0 of orbit 0 and starts the first slot
            self.locked = True
            self.bunch = 0
            self.orbit = 0
            self.crossings = 0
            self.start_orbit(cycle)
        else:
            self.bunch += 1
            self.crossings += 1
            if self.bunch == self.orbit_length:
                self.bunch = 0
                self.orbit += 1
                self.start_orbit(cycle)
            if bool(valid and bc0) != (self.bunch == 0):
                self.stats.bc0_errors += 1

        if valid and resync:
            self.event_count = 0

        if self.bunch in self.starts:
            event = Event(self.seq, self.bunch, self.orbit, self.epoch, self.active, cycle,
                          self.crossings)
            event.front = frontend.EventFrontend(event.cfg, event.p, event.bunch)
            self.seq = (self.seq + 1) & SEQ_MASK
            self.reading = event
            self.flight.append(event)
            self.events.append(event)

    # LANES
    def read_lanes(self, cycle):
        event = self.reading
        index = None
        if event is not None and 0 <= cycle - event.start < 9 * event.p:
            index = cycle - event.start
        self.read_index = (index, event)

        # Alignment runs on every lane whatever LANE_MASK says; the event ignores inactive lanes.
        # An aligned lane pops a word on every cycle, gaps included, and a loss outside a packet
        # flags no event.
        reads = {}
        for number, lane in enumerate(self.lanes):
            if lane.aligned:
                value = lane.read(cycle)
                if value is None:
                    lane.flush()
                    self.count_loss(cycle, number)
                if index is not None:
                    reads[number] = value
            elif index == 0 and event.bunch == 0:
                value = lane.try_align(cycle)
                if value is not None:
                    reads[number] = value
                    self.show_aligned(cycle, number)

        if index is None:
            return
        front = event.front
        usable = {number for number, state in enumerate(front.lanes) if state.usable}
        lost = front.step(index, reads)
        self.count_reads(cycle, index, event, reads, usable)
        for number in lost:
            state = front.lanes[number]
            if state.disagreements >= frontend.DISAGREE_LIMIT:
                window = VoteWindow(number, event.seq, cycle, deque(self.lanes[number].fifo))
                self.vote_windows.append(window)
                self.stats.alignment_losses[number] += 1
                self.lanes[number].flush()
                # Shown when the vote is known, or at the lane's own loss before then
                self.later[window.known].append(("vote", number, window))
            else:
                self.lanes[number].flush()
                self.stats.alignment_losses[number] += 1
                self.show_loss(cycle, number)
        if index == 9 * event.p - 1:
            self.reading = None
            self.finish(event)

    def count_loss(self, cycle, number):
        # An inactive lane loses its alignment on an empty read or an overflow but counts nothing
        if self.active.lane_mask >> number & 1:
            self.stats.alignment_losses[number] += 1
            self.show_loss(cycle, number)
        else:
            self.show_status(cycle, number, 0)

    # LANE STATISTICS AS SHOWN
    # Counts and status bits are kept on the cycle of the read that causes them. A vote loss is
    # shown when the vote is known, or at the lane's own loss in between, and a lane realigned
    # while its vote is pending shows as aligned from the cycle after the vote is known.
    def pending_window(self, cycle, number):
        for window in self.vote_windows[-LANES:]:
            if window.lane == number and window.pending(cycle):
                return window
        return None

    def show(self, cycle, number, index, value):
        if self.shown[number][index] == value:
            return
        self.shown[number][index] = value
        self.lane_history.setdefault((number, index), [(0, 0)]).append((cycle, value))

    def add(self, cycle, number, index, count=1):
        self.show(cycle, number, index, min(self.shown[number][index] + count, 0xFFFFFFFF))

    def show_status(self, cycle, number, status):
        if self.pending_window(cycle, number) is None:
            self.show(cycle, number, STAT_STATUS, status)

    def show_aligned(self, cycle, number):
        window = self.pending_window(cycle, number)
        if window is None:
            self.show(cycle, number, STAT_STATUS, STATUS_ALIGNED)
        else:
            self.later[window.known + 1].append(("status", number, None))

    def show_loss(self, cycle, number):
        window = self.pending_window(cycle, number)
        if window is None:
            self.add(cycle, number, STAT_LOSSES)
            self.show(cycle, number, STAT_STATUS, 0)
        else:
            self.later[window.known].append(("loss", number, None))

    def count_reads(self, cycle, index, event, reads, usable):
        """Words and packets of an active lane, and its header errors and usable bit at word 0."""
        front = event.front
        for number, value in reads.items():
            if not front.active(number) or value is None:
                continue
            if index == 0:
                self.add(cycle, number, STAT_WORDS)
                if front.usable0 >> number & 1:
                    self.add(cycle, number, STAT_PACKETS)
                    self.show_status(cycle, number, STATUS_ALIGNED | STATUS_USABLE)
                else:
                    self.add(cycle, number, STAT_HEADER)
            elif number in usable:
                self.add(cycle, number, STAT_WORDS)
                if index == 9 * event.p - 1 and front.lanes[number].crc_error:
                    self.add(cycle, number, STAT_CRC)
        if index == 0:
            for number in range(LANES):
                if not front.usable0 >> number & 1:
                    status = self.shown[number][STAT_STATUS] & STATUS_ALIGNED
                    self.show_status(cycle, number, status if self.lanes[number].aligned else 0)

    def settle(self, cycle):
        """Shows what waited for a vote."""
        for kind, number, window in self.later.pop(cycle, []):
            lane = self.lanes[number]
            if kind == "vote":
                if window.self_loss is None:
                    self.add(cycle, number, STAT_LOSSES)
                    self.show(cycle, number, STAT_STATUS, 0)
            elif kind == "loss":
                self.add(cycle, number, STAT_LOSSES)
                self.show(cycle, number, STAT_STATUS, 0)
            elif lane.aligned:
                event = self.reading
                usable = event is not None and event.front.lanes[number].usable
                self.show(cycle, number, STAT_STATUS,
                          STATUS_ALIGNED | (STATUS_USABLE if usable else 0))

    def clear_shown(self, cycle):
        for number in range(LANES):
            for index in range(LANE_STAT_WORDS):
                self.show(cycle, number, index, 0)

    def lane_stat(self, number, index, cycle):
        """LANE_STAT[number][index] as the chip shows it on a cycle."""
        history = self.lane_history.get((number, index), [(0, 0)])
        return history[bisect_right(history, (cycle, 0xFFFFFFFFF)) - 1][1]

    def finish(self, event):
        cfg = event.cfg
        result = event.front.result()
        clusters = cluster.cluster_event(result.tc_cycles, cfg, event.start, self.release_last)
        self.release_last = clusters.released.last
        selection = output.select(clusters.sums, cfg)

        flags = result.flags
        flags |= frontend.FLAG_SEED_CAP if clusters.seed_cap else 0
        flags |= frontend.FLAG_WINDOW_CAP if clusters.window_cap else 0
        flags |= frontend.FLAG_Q_CAP if clusters.q_cap else 0
        flags |= frontend.FLAG_OUT_TRUNC if selection.truncated else 0

        header = output.FrameHeader(
            epoch=event.epoch, p=cfg.p, bunch=event.bunch, seq=event.seq, n=selection.n,
            flags=flags, orbit=event.orbit, clusters=len(clusters.seeds),
            eligible=selection.eligible, sent=len(selection.sent), total=clusters.total,
            unclustered=clusters.unclustered, not_sent=selection.not_sent,
            usable=result.usable0, error_lanes=result.error_lanes, time_mode=cfg.time_mode,
            split_mode=cfg.split_mode)
        words = output.frame_words(header, selection, clusters.sums, cfg)

        event.result = result
        event.clusters = clusters
        event.selection = selection
        event.header = header
        event.words = words
        for offset, value in enumerate(words):
            self.out.append((event.frame + offset, value, offset == 0))

        stats = self.stats
        stats.events += 1
        stats.seed_cap += clusters.seed_cap
        stats.window_cap += clusters.window_cap
        stats.q_cap += clusters.q_cap
        stats.truncated += selection.truncated
        stats.tower_overflow += result.tower_overflow
        for number, lane in enumerate(result.lanes):
            stats.header_errors[number] += lane.header_error
            stats.crc_errors[number] += lane.crc_error
            stats.dropped[number] += lane.dropped
            stats.time_checks[number] += lane.time_check

    # STATISTICS
    # Only the counters that the event model keeps can be read; the readout counters are refused.
    # Words, packets and lane status change within an event, so they are read as shown.
    def read_stat(self, addr, cycle=None):
        stats = self.stats
        if ADDR_LANE_STAT <= addr < ADDR_LANE_STAT + 0x20 * LANES:
            lane, index = (addr - ADDR_LANE_STAT) >> 5, ((addr - ADDR_LANE_STAT) & 0x1F) >> 2
            if index in (STAT_WORDS, STAT_PACKETS, STAT_STATUS) and cycle is not None:
                return self.lane_stat(lane, index, cycle)
            table = {2: stats.header_errors, 3: stats.crc_errors, 4: stats.alignment_losses,
                     5: stats.dropped, 7: stats.time_checks}
            if index in table:
                return table[index][lane]
        elif ADDR_CHIP_STAT <= addr < ADDR_CHIP_STAT + 4 * 9:
            return [stats.bc0_errors, stats.spacing_errors, stats.events, stats.seed_cap,
                    stats.window_cap, stats.q_cap, stats.truncated, 0,
                    stats.tower_overflow][(addr - ADDR_CHIP_STAT) >> 2]
        raise ValueError("statistic 0x%04x is not modelled" % addr)

    # RUN
    def run(self, stimulus):
        apb = {}
        for cycle, addr, data in stimulus.apb:
            apb.setdefault(cycle, []).append((addr, data))
        probes = {}
        for cycle, addr in stimulus.probes:
            probes.setdefault(cycle, []).append(addr)
        in_reset = set()
        for first, last in stimulus.resets:
            in_reset.update(range(first, last + 1))

        for cycle in range(stimulus.cycles):
            if cycle in in_reset:
                if cycle - 1 not in in_reset:
                    # The output flops clear on the edge that first samples rst, so the word of
                    # this cycle is still sent and the rest of every frame is lost
                    self.out = [item for item in self.out if item[0] <= cycle]
                    self.reset()
                    self.clear_shown(cycle)
                for addr, data in apb.get(cycle, []):
                    self.apb_results.append((cycle, addr & 0xFFFC, data, False))
                continue

            # A commit sampled on the cycle of a bunch-0 crossing applies at that crossing
            for addr, data in apb.get(cycle, []):
                self.apb_write(cycle, addr, data)
            self.flight = [event for event in self.flight if event.frame_end >= cycle]

            command = stimulus.fc.get(cycle)
            valid = command is not None
            bc0, l1a, resync = command if valid else (0, 0, 0)
            if self.phase0 is None and valid:
                self.phase0 = cycle
            if self.phase0 is not None:
                on_phase0 = (cycle - self.phase0) % CYCLES_PER_BX == 0
                if valid != on_phase0:
                    self.stats.spacing_errors += 1
                if on_phase0:
                    self.crossing(cycle, valid, bc0, l1a, resync)

            if self.locked:
                self.read_lanes(cycle)
            pending = [window for window in self.vote_windows[-LANES:]
                       if window.judged <= cycle <= window.known]
            index, event = self.read_index if self.locked else (None, None)
            for window in pending:
                window.read(cycle, index, event)
                # The vote's loss is shown at the lane's own loss when that comes first
                if window.self_loss == cycle:
                    self.add(cycle, window.lane, STAT_LOSSES)
                    self.show(cycle, window.lane, STAT_STATUS, 0)

            for number, lane in enumerate(self.lanes):
                value = stimulus.lanes[number].get(cycle)
                for window in pending:
                    if window.lane == number and value is not None:
                        window.arrive(cycle, value)
                if value is not None and lane.arrive(cycle, value):
                    lane.flush()
                    self.count_loss(cycle, number)
            self.settle(cycle)

            for addr in probes.get(cycle, []):
                self.stat_reads.append((cycle, addr, self.read_stat(addr, cycle)))

        self.out = sorted(item for item in self.out if item[0] < stimulus.cycles)
        return self.out


def run(stimulus):
    chip = Chip()
    chip.run(stimulus)
    return chip
