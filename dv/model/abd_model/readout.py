import random
from bisect import bisect_left, bisect_right
from dataclasses import dataclass, field

from . import output, packet

READOUT_MARKER = 0x5A
TOWERS = 2048
TOWER_WORDS = 512
TOWER_GROUP = 16
TOWER_GROUPS = TOWERS // TOWER_GROUP
SUM16_MAX = 0xFFFF
EVENT_NUMBER_MASK = 0xFFFFFF
STAT_MAX = 0xFFFFFFFF

K = 16                  # L1A queue entries
R = 12288               # retention in cycles after the frame header
M_MAX = 1030            # largest packet in the derandomizer, in words
C_MAX = 387             # largest copy time, in cycles
DERANDOMIZER = 8192
ACCEPT = 5              # acceptance cycle after t0
DECIDE = 3              # cycle of the buffer state used for the decision
THROTTLE = 7            # cycle of the buffer state used for throttle

HEADER_WORDS = 2
FRAME_WORDS = 4

# Header bits of a packet
FULL_BIT = 55
NOT_HELD_BIT = 54
SATURATED_BIT = 53
SPARSE_BIT = 52
OVERFLOW_BIT = 51
LOST_BIT = 50


# TOWERS
@dataclass
class Towers:
    sums: list              # 2048 sums saturated to 16 bits
    nonzero: int
    saturated: bool


def towers_of(totals):
    sums = [min(total, SUM16_MAX) for total in totals]
    return Towers(sums, sum(1 for value in sums if value), any(t > SUM16_MAX for t in totals))


def is_sparse(nonzero):
    return (nonzero + 1) // 2 < TOWER_WORDS


def tower_section(towers):
    """Tower words of a full record and the sparse bit."""
    if not is_sparse(towers.nonzero):
        words = []
        for index in range(TOWER_WORDS):
            value = 0
            for part in range(4):
                value |= towers.sums[4 * index + part] << (16 * part)
            words.append(value)
        return words, False

    entries = [(tower << 16) | value for tower, value in enumerate(towers.sums) if value]
    if len(entries) % 2:
        entries.append(0)
    words = [entries[i] | (entries[i + 1] << 32) for i in range(0, len(entries), 2)]
    return words, True


def tower_copy_time(towers):
    if not is_sparse(towers.nonzero):
        return TOWER_WORDS // 4

    cycles = 0
    carry = 0
    for group in range(TOWER_GROUPS):
        first = TOWER_GROUP * group
        entries = carry + sum(1 for value in towers.sums[first:first + TOWER_GROUP] if value)
        if group == TOWER_GROUPS - 1:
            words = (entries + 1) // 2
        else:
            words = entries // 2
            carry = entries % 2
        cycles += max(1, (words + 3) // 4)
    return cycles


# EVENTS
@dataclass
class Held:
    """What the rings keep of one event."""
    seq: int
    epoch: int
    slot: int               # X_j as a cycle, t0 of the slot's first crossing
    frame: int              # W_j
    p: int
    sent: int               # s_j
    frame_words: list       # header and sent records, four lanes each
    towers: Towers

    @property
    def available(self):
        return self.frame + 9 * self.p

    @property
    def payload(self):
        return FRAME_WORDS * (1 + self.sent) + len(tower_section(self.towers)[0])

    @property
    def copy_time(self):
        return 1 + (1 + self.sent) + tower_copy_time(self.towers)

    def payload_words(self):
        words = []
        for value in self.frame_words:
            words += output.word_to_lanes(value)
        towers, sparse = tower_section(self.towers)
        return words + towers, sparse


def held_event(event):
    """The ring contents of a chip model event whose frame was formed."""
    sent = len(event.selection.sent)
    return Held(event.seq, event.epoch, event.start, event.frame, event.p, sent,
                event.words[:1 + sent], towers_of(event.result.towers))


# RECORDS
@dataclass
class Record:
    slot: int               # t0 of the L1A's crossing
    number: int             # event number
    bunch: int
    orbit: int
    accepted: int = 0       # a
    event: Held = None      # target event
    full: bool = False
    not_held: bool = False
    overflow: bool = False
    lost: bool = False
    size: int = HEADER_WORDS
    copy_time: int = 1
    start: int = 0
    end: int = 0
    words: list = field(default_factory=list)

    def packet(self):
        """Derandomizer words followed by the CRC word."""
        body, sparse = self.event.payload_words() if self.full else ([], False)
        saturated = self.full and self.event.towers.saturated
        header = (READOUT_MARKER << 56) | (int(self.full) << FULL_BIT) \
            | (int(self.not_held) << NOT_HELD_BIT) | (int(saturated) << SATURATED_BIT) \
            | (int(sparse) << SPARSE_BIT) | (int(self.overflow) << OVERFLOW_BIT) \
            | (int(self.lost) << LOST_BIT) | ((self.number & EVENT_NUMBER_MASK) << 24) \
            | ((self.bunch & 0xFFF) << 12) | len(body)
        tag = (self.orbit & 0xFFFFFFFF) << 32
        if self.event is not None:
            tag |= ((self.event.seq & 0xFFFF) << 16) | (self.event.epoch << 15)
        if self.full:
            tag |= self.event.towers.nonzero
        words = [header, tag] + body
        return words + [packet.crc32(words)]


@dataclass
class Statistics:
    accepted: int = 0       # CHIP_STAT[9]
    throttled: int = 0      # CHIP_STAT[10]
    refused: int = 0        # CHIP_STAT[11]
    not_held: int = 0       # CHIP_STAT[12]
    overflow: int = 0       # CHIP_STAT[13]
    full: int = 0
    short: int = 0


@dataclass
class Segment:
    """The run between two core resets, with the schedule's lock and orbits."""
    first: int              # first cycle out of reset
    last: int               # last cycle before the next reset or the end of the run
    lock: int = None        # t0 of crossing 0, None when the schedule never locks
    orbits: list = field(default_factory=list)      # (t0 of bunch 0, orbit, active Config)
    events: dict = field(default_factory=dict)      # slot t0 -> Held
    shown: int = None       # last cycle of the segment's throttle and port words

    def __post_init__(self):
        if self.shown is None:
            self.shown = self.last


class Port:
    """Non-CRC word transfers on the readout port, to count O."""

    def __init__(self, transfers):
        self.cycles = sorted(cycle for cycle, _, last in transfers if not last)
        self.packets = sorted(cycle for cycle, _, last in transfers if last)

    def sent(self, first, cycle):
        """Packets and words, CRC words included, transferred from first through cycle."""
        packets = bisect_right(self.packets, cycle) - bisect_left(self.packets, first)
        return packets, packets + self.sent_before(first, cycle + 1)

    def sent_before(self, first, cycle):
        return bisect_left(self.cycles, cycle) - bisect_left(self.cycles, first)


class SimulatedPort:
    """A readout sink for runs without the chip: a record's words leave in order, one per ready
    cycle, from delay cycles after its copy ends. Used by the self-tests and case planning."""

    def __init__(self, delay=2, ready=None):
        self.delay = delay
        self.ready = ready or (lambda cycle: True)
        self.readout = None
        self.transfers = []
        self.word_cycles = []
        self.cycle = 0
        self.index = 0
        self.offset = 0

    def advance(self, until):
        records = self.readout.records
        while self.cycle < until:
            if self.index < len(records):
                record = records[self.index]
                if self.cycle >= record.end + self.delay and self.ready(self.cycle):
                    last = self.offset == len(record.words) - 1
                    self.transfers.append((self.cycle, record.words[self.offset], int(last)))
                    if not last:
                        self.word_cycles.append(self.cycle)
                    self.offset += 1
                    if last:
                        self.index += 1
                        self.offset = 0
            self.cycle += 1

    def sent_before(self, first, cycle):
        self.advance(cycle)
        return bisect_left(self.word_cycles, cycle) - bisect_left(self.word_cycles, first)


class Sender:
    """An L1A source for runs without the testbench, from the settings of a case's "l1a" key:
    a list of crossings or Poisson L1As at a rate in kHz of the 40 MHz crossing rate, held
    back while the throttle seen delay crossings earlier is high when obey_throttle is set."""

    def __init__(self, readout, settings, resync=()):
        self.readout = readout
        self.settings = settings
        self.listed = set(settings.get("crossings", []))
        self.resync = set(resync)
        self.rng = random.Random(settings.get("seed", 1))
        self.sent = {}

    def get(self, slot, default):
        settings = self.settings
        crossing = (slot - self.readout.segment.lock) // 9
        if settings.get("mode") == "poisson":
            wanted = self.rng.random() < settings.get("rate_khz", 750) / 40000.0
            last = settings.get("last")
            wanted = wanted and crossing >= settings.get("first", 0) and (
                last is None or crossing <= last)
        else:
            wanted = crossing in self.listed
        if wanted and settings.get("obey_throttle"):
            wanted = not self.readout.throttle.get(slot - 9 * settings.get("delay", 2), True)
        command = (int(crossing in self.resync), int(wanted))
        if any(command):
            self.sent[slot] = command
            return command
        return default


# ACCEPTANCE, COPY AND THROTTLE
class Readout:
    def __init__(self, segment, port):
        self.segment = segment
        self.port = port
        self.records = []
        self.refused = []           # slot t0 of every refused L1A
        self.throttled = []         # slot t0 of every L1A received with throttle high
        self.stats = Statistics()
        self.throttle = {}          # t0 -> m_throttle during that crossing
        self.event_number = 0
        self.lost = False
        self.starts = [start for start, _, _ in segment.orbits]
        self.accepted = []          # acceptance cycle of every record
        self.ends = []              # last copy cycle of every record, rising
        self.reserved = [0]         # running sum of record sizes

    def bank(self, cycle):
        index = bisect_right(self.starts, cycle) - 1
        return self.segment.orbits[index]

    def state(self, cycle):
        """O, Q and F at the start of a cycle, from the records accepted before it."""
        count = bisect_left(self.accepted, cycle)
        occupancy = self.reserved[count] - self.port.sent_before(self.segment.first, cycle)
        queued = count - bisect_left(self.ends, cycle, 0, count)
        free_from = self.ends[count - 1] + 1 if count else 0
        return occupancy, queued, free_from

    def statistics(self, cycle):
        """CHIP_STAT[9] to CHIP_STAT[15] as they stand after cycle."""
        records = [record for record in self.records if record.accepted <= cycle]
        packets, words = self.port.sent(self.segment.first, cycle)
        return {
            9: len(records),
            10: sum(1 for slot in self.throttled if slot + ACCEPT <= cycle),
            11: sum(1 for slot in self.refused if slot + ACCEPT <= cycle),
            12: sum(1 for record in records if record.not_held),
            13: sum(1 for record in records if record.overflow),
            14: packets,
            15: words,
        }

    def throttle_terms(self, cycle):
        """The derandomizer, queue and copy backlog conditions of throttle."""
        occupancy, queued, free_from = self.state(cycle)
        cfg = self.bank(cycle)[2]
        depth = cfg.throttle_depth
        backlog = max(0, free_from - cycle)
        return (DERANDOMIZER - occupancy < (depth + 1) * M_MAX,
                K - queued < depth + 1,
                backlog > R - 9 * cfg.l1a_latency - (depth + 1) * C_MAX)

    def throttle_at(self, cycle):
        return any(self.throttle_terms(cycle))

    def tags(self, slot):
        start, orbit, _ = self.bank(slot)
        return (slot - start) // 9, orbit

    def target(self, slot, accepted):
        latency = self.bank(slot)[2].l1a_latency
        target = slot - 9 * latency
        if target < self.segment.lock:
            return None
        event = self.segment.events.get(target)
        if event is None or accepted < event.available:
            return None
        return event

    def l1a(self, slot, throttled):
        accepted = slot + ACCEPT
        number = self.event_number
        self.event_number = (self.event_number + 1) & EVENT_NUMBER_MASK
        if throttled:
            self.stats.throttled += 1
            self.throttled.append(slot)

        occupancy, queued, free_from = self.state(slot + DECIDE)
        if queued == K or DERANDOMIZER - occupancy < HEADER_WORDS:
            self.stats.refused += 1
            self.refused.append(slot)
            self.lost = True
            return None

        bunch, orbit = self.tags(slot)
        record = Record(slot, number, bunch, orbit, accepted, lost=self.lost)
        self.lost = False
        event = self.target(slot, accepted)
        record.event = event
        if event is None or accepted + event.copy_time - event.frame > R:
            record.not_held = True
        elif (DERANDOMIZER - occupancy >= HEADER_WORDS + event.payload
              and max(accepted + 1, free_from) + event.copy_time - 1 - event.frame <= R):
            record.full = True
            record.size = HEADER_WORDS + event.payload
            record.copy_time = event.copy_time
        else:
            record.overflow = True

        previous_end = self.records[-1].end if self.records else accepted
        record.start = max(accepted + 1, previous_end + 1)
        record.end = record.start + record.copy_time - 1
        record.words = record.packet()
        self.records.append(record)
        self.accepted.append(accepted)
        self.ends.append(record.end)
        self.reserved.append(self.reserved[-1] + record.size)

        self.stats.accepted += 1
        self.stats.not_held += record.not_held
        self.stats.overflow += record.overflow
        self.stats.full += record.full
        self.stats.short += not record.full
        return record

    def run(self, slots):
        """Take the fast-control slots of the segment: t0 -> (resync, l1a)."""
        segment = self.segment
        if segment.lock is None:
            return
        throttle = True
        slot = segment.lock
        while slot <= segment.shown:
            self.throttle[slot] = throttle
            if slot > segment.last:
                break
            resync, l1a = slots.get(slot, (0, 0))
            if resync:
                self.event_number = 0
            if l1a:
                self.l1a(slot, throttle)
            throttle = self.throttle_at(slot + THROTTLE)
            slot += 9


# RUN
def segments(chip_model, cycles, resets):
    """Split a chip model run at its core resets."""
    result = []
    first = 0
    # The outputs are flops with a synchronous reset, so the first cycle with rst high still
    # shows the segment's throttle and readout word
    for reset_first, reset_last in sorted(resets) + [(cycles, cycles)]:
        if reset_first > first:
            result.append(Segment(first, reset_first - 1,
                                  shown=min(reset_first, cycles - 1)))
        first = reset_last + 1

    for segment in result:
        for start, orbit, cfg in chip_model.banks:
            if segment.first <= start <= segment.last:
                if orbit == 0 and segment.lock is None:
                    segment.lock = start
                segment.orbits.append((start, orbit, cfg))
        for event in chip_model.events:
            if (segment.first <= event.start and event.words is not None
                    and event.frame + 9 * event.p <= segment.last):
                segment.events[event.start] = held_event(event)
    return result


def model(chip_model, cycles, resets, slots, transfers):
    """Records and throttle of a run, one Readout for every segment whose schedule locks.

    slots maps the t0 cycle of every crossing with L1A or RESYNC to (resync, l1a), and
    transfers lists every readout port transfer as (cycle, word, last).
    """
    port = Port(transfers)
    readouts = []
    for segment in segments(chip_model, cycles, resets):
        if segment.lock is not None:
            readout = Readout(segment, port)
            readout.run(slots)
            readouts.append(readout)
    return readouts


def simulate(chip_model, cycles, slots=None, delay=2, ready=None, sender=None):
    """One locked segment without resets, against a simulated sink; sender, when given, is
    called with the Readout and returns the slot source that replaces slots."""
    segment = segments(chip_model, cycles, [])[0]
    port = SimulatedPort(delay, ready)
    result = Readout(segment, port)
    port.readout = result
    source = sender(result) if sender else (slots or {})
    result.run(source)
    port.advance(cycles)
    return result, port


# RDO ALONE
# A run of rdo without the rest of the chip: slots of P crossings from bunch 0 of every orbit,
# each event a copy of one template whose header takes the slot's bunch, seq and orbit, with
# the frame header on cycle t0 + 9P - 1 + L.
SEQ_MASK = 0xFFFF


@dataclass
class Template:
    words: list             # frame header and N slots, as the output port carries them
    sent: int
    epoch: int
    towers: Towers


def template_of(event):
    return Template(list(event.words), len(event.selection.sent), event.epoch,
                    towers_of(event.result.towers))


def slot_seq(start, p, orbit_length):
    orbit, bunch = divmod(start, orbit_length)
    return (orbit * (orbit_length // p) + bunch // p) & SEQ_MASK


def slot_header(header, bunch, seq, orbit):
    header &= ~((0xFFF << 36) | (SEQ_MASK << 20) | (0xFFFFFFFF << 96))
    return header | (bunch << 36) | (seq << 20) | (orbit << 96)


def standalone_segment(templates, p, latency, orbit_length, lock, last, cfg):
    """The Segment of an rdo run that locks on cycle lock and ends on cycle last."""
    segment = Segment(0, last, lock)
    crossings = (last - lock) // 9 + 1
    for orbit in range(crossings // orbit_length + 1):
        segment.orbits.append((lock + 9 * orbit_length * orbit, orbit, cfg))
    starts = [orbit * orbit_length + p * index
              for orbit in range(crossings // orbit_length + 1)
              for index in range(orbit_length // p)]
    for start in starts:
        slot = lock + 9 * start
        frame = slot + 9 * p - 1 + latency
        if frame + 9 * p > last:
            break
        seq = slot_seq(start, p, orbit_length)
        template = templates[seq % len(templates)]
        orbit, bunch = divmod(start, orbit_length)
        words = [slot_header(template.words[0], bunch, seq, orbit)] + template.words[1:]
        segment.events[slot] = Held(seq, template.epoch, slot, frame, p, template.sent,
                                    words[:1 + template.sent], template.towers)
    return segment
