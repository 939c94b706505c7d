from . import output, packet

READOUT_MARKER = 0x5A
TOWER_WORDS = 512
SUM16_MAX = 0xFFFF


def find_event(events, crossing, latency):
    """The event whose slot contains crossing - latency; crossings count from the lock."""
    target = crossing - latency
    for event in events:
        first = event.crossing
        if first <= target < first + event.p:
            return event
    return None


def payload(event):
    """Frame header, sent cluster records and tower sums, lane 0 of a 256-bit word first."""
    words = output.word_to_lanes(event.words[0])
    for value in event.words[1:1 + len(event.selection.sent)]:
        words += output.word_to_lanes(value)
    # Tower 4w + k sits in bits 16k + 15:16k of tower word w
    sums = [min(total, SUM16_MAX) for total in event.result.towers]
    for index in range(TOWER_WORDS):
        value = 0
        for part in range(4):
            value |= sums[4 * index + part] << (16 * part)
        words.append(value)
    saturated = any(total > SUM16_MAX for total in event.result.towers)
    return words, saturated


def packet_words(event, event_number, bunch, orbit, seq, held):
    """One readout packet: header, tag word, payload when held, CRC word."""
    body, saturated = payload(event) if held else ([], False)
    header = (READOUT_MARKER << 56) | (int(held) << 55) | (int(not held) << 54) \
        | (int(saturated) << 53) | ((event_number & 0xFFFFFF) << 24) | ((bunch & 0xFFF) << 12) \
        | len(body)
    tag = ((orbit & 0xFFFFFFFF) << 32) | ((seq & 0xFFFF) << 16)
    words = [header, tag] + body
    return words + [packet.crc32(words)]
