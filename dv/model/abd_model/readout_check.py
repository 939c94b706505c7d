import argparse
import json
import os
import pickle
import sys
import zlib

from . import chip, readout, stimulus

FAIL_LINES = 20
STAT_BASE = 0x0A00
STAT_WINDOW = 64
LANE_STAT_BASE = 0x0800
LANE_STAT_LAG = 8           # cycles allowed for a count to reach LANE_STAT after its cause
LANE_STAT_NAMES = ("words", "packets", "header errors", "CRC errors", "alignment losses",
                   "dropped records", "status")
STAT_NAMES = {9: "L1As accepted", 10: "L1As throttled", 11: "L1As refused",
              12: "records not held", 13: "overflow records", 14: "packets sent",
              15: "readout words sent"}


class CheckError(Exception):
    pass


# CASE FOLDER
def read_lines(folder, name):
    path = os.path.join(folder, name)
    if not os.path.exists(path):
        raise CheckError("missing file %s" % path)
    with open(path) as handle:
        return [line.split() for line in handle if line.strip()]


def read_case_txt(folder):
    info = {"resets": []}
    for fields in read_lines(folder, "case.txt"):
        if fields[0] == "reset":
            info["resets"].append((int(fields[1]), int(fields[2])))
        elif len(fields) == 2 and fields[1].lstrip("-").isdigit():
            info[fields[0]] = int(fields[1])
    for key in ("cycles", "lock_cycle"):
        if key not in info:
            raise CheckError("case.txt has no %s line" % key)
    return info


def read_plan(path):
    plan = {"skew": {}, "faults": []}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0] == "skew":
                plan["skew"][int(fields[1])] = int(fields[2])
            elif fields and fields[0] == "fault":
                plan["faults"].append({"event": int(fields[1]), "lane": int(fields[2]),
                                       "kind": fields[3], "word": int(fields[4]),
                                       "cycles": int(fields[5])})
    return plan


def load_case(folder):
    path = os.path.join(folder, "case.json")
    if not os.path.exists(path):
        raise CheckError("missing file %s" % path)
    with open(path) as handle:
        return json.load(handle)


def model_run(case, info, plan=None):
    scenario = stimulus.build(case, plan) if plan else stimulus.build(case)
    if scenario.lock_cycle != info["lock_cycle"] or scenario.stimulus.cycles != info["cycles"]:
        raise CheckError("case.json does not rebuild the run in case.txt")
    scenario.stimulus.resets = list(info["resets"])
    return chip.run(scenario.stimulus)


# EXPECTED AND OBSERVED
def expected(folder, plan=None):
    info = read_case_txt(folder)
    case = load_case(folder)
    lock = info["lock_cycle"]

    slots = {}
    for fields in read_lines(folder, "l1a_sent.txt"):
        slots[lock + 9 * int(fields[0])] = (int(fields[1]), int(fields[2]))
    transfers = [(lock + int(fields[0]), int(fields[1], 16), int(fields[2]))
                 for fields in read_lines(folder, "rdo_words.txt")]
    throttle = [(int(fields[0]), int(fields[1])) for fields in read_lines(folder, "throttle.txt")]

    saved = os.path.join(folder, "model.pickle")
    if os.path.exists(saved) and plan is None:
        with open(saved, "rb") as handle:
            chip_model = pickle.load(handle)
    else:
        chip_model = model_run(case, info, plan)
    readouts = readout.model(chip_model, info["cycles"], info["resets"], slots, transfers)
    return case, info, readouts, transfers, throttle, chip_model


def expected_throttle(readouts, resets, cycle):
    # Throttle is a flop with a synchronous reset, so it rises on the cycle after rst is first
    # high and is still high on the cycle after rst falls
    for first, last in resets:
        if first < cycle <= last + 1:
            return 1
    for item in readouts:
        if item.segment.first <= cycle <= item.segment.shown and cycle in item.throttle:
            return int(item.throttle[cycle])
    return 1


def split_packets(words):
    """Observed packets, each ended by a word with last set; a trailing cut packet last."""
    packets = [[]]
    for item in words:
        packets[-1].append(item)
        if item[3]:
            packets.append([])
    if not packets[-1]:
        packets.pop()
    return packets


def compare_packets(readouts, transfers, cycles, fails):
    """Every packet word and CRC of every segment; a segment cut by a reset may end early."""
    used = set()
    for item in readouts:
        segment = item.segment
        words = [(index, cycle, word, last) for index, (cycle, word, last) in enumerate(transfers)
                 if segment.first <= cycle <= segment.shown]
        used.update(index for index, _, _, _ in words)
        cut = segment.last < cycles - 1
        observed = split_packets(words)
        for number, record in enumerate(item.records):
            label = "packet %d (event number %d, crossing %d)" % (
                number, record.number, (record.slot - segment.lock) // 9)
            if number >= len(observed):
                if not cut:
                    fails.append("FAIL %s was never sent" % label)
                continue
            packet = observed[number]
            complete = bool(packet[-1][3])
            if packet[0][1] <= record.accepted:
                fails.append("FAIL %s leaves at cycle %d, before its L1A is accepted at %d"
                             % (label, packet[0][1] - segment.lock,
                                record.accepted - segment.lock))
            for offset, (_, cycle, word, last) in enumerate(packet):
                want = record.words[offset] if offset < len(record.words) else None
                want_last = offset == len(record.words) - 1
                if want is None or word != want or last != want_last:
                    fails.append("FAIL %s word %d at cycle %d: expected %s, observed %016x last %d"
                                 % (label, offset, cycle - segment.lock,
                                    "no word" if want is None else "%016x last %d"
                                    % (want, want_last), word, last))
                    break
            if complete:
                body = [word for _, _, word, _ in packet[:-1]]
                crc = zlib.crc32(b"".join(word.to_bytes(8, "little") for word in body))
                if packet[-1][2] != crc:
                    fails.append("FAIL %s CRC word %016x, zlib.crc32 gives %08x"
                                 % (label, packet[-1][2], crc))
                if len(packet) < len(record.words):
                    fails.append("FAIL %s has %d words, expected %d"
                                 % (label, len(packet), len(record.words)))
            elif not cut:
                fails.append("FAIL %s: %d of %d words sent" % (label, len(packet),
                                                                len(record.words)))
        for packet in observed[len(item.records):]:
            fails.append("FAIL unexpected readout packet of %d words from cycle %d"
                         % (len(packet), packet[0][1] - segment.lock))

    for index, (cycle, word, _) in enumerate(transfers):
        if index not in used:
            fails.append("FAIL readout word %016x at cycle %d while in reset or unlocked"
                         % (word, cycle))


def lost_and_duplicated(readouts, transfers, cycles):
    """Records without a complete packet and packets sent twice, keyed by event number and
    crossing tags. Segments cut by a reset are left out, because a reset discards records."""
    lost = duplicated = 0
    for item in readouts:
        segment = item.segment
        if segment.last < cycles - 1:
            continue
        words = [(index, cycle, word, last) for index, (cycle, word, last) in enumerate(transfers)
                 if segment.first <= cycle <= segment.shown]
        keys = [(packet[0][2] >> 12 & 0xFFFFFFFFF, packet[1][2] >> 32)
                for packet in split_packets(words) if packet[-1][3] and len(packet) > 2]
        wanted = {((record.number & readout.EVENT_NUMBER_MASK) << 12 | record.bunch & 0xFFF,
                   record.orbit & 0xFFFFFFFF) for record in item.records}
        lost += len(wanted - set(keys))
        duplicated += len(keys) - len(set(keys))
    return lost, duplicated


def throttle_causes(readouts):
    """Crossings on which each condition of throttle holds: derandomizer, queue, backlog."""
    counts = [0, 0, 0]
    for item in readouts:
        for slot in sorted(item.throttle):
            if slot > item.segment.last:
                break
            for index, held in enumerate(item.throttle_terms(slot + readout.THROTTLE)):
                counts[index] += held
    return counts


def throttle_rises(throttle):
    return sum(1 for before, after in zip(throttle, throttle[1:]) if after[1] > before[1])


def compare_throttle(readouts, resets, lock, throttle, fails):
    high = 0
    for crossing, value in throttle:
        want = expected_throttle(readouts, resets, lock + 9 * crossing)
        high += value
        if value != want:
            fails.append("FAIL throttle at crossing %d: expected %d, observed %d"
                         % (crossing, want, value))
    return high


def compare_statistics(folder, case, readouts, lock, fails):
    """Reads of CHIP_STAT[9] to CHIP_STAT[15] that the testbench logged, when it logged any.

    A read is sampled by the core a few cycles before it completes, so a value that the
    statistic held at any cycle of the window before the logged cycle is accepted."""
    wanted = sum(1 for item in case.get("checks", []) if item.get("op") == "rs")
    path = os.path.join(folder, "stat_reads.txt")
    if not os.path.exists(path):
        if wanted:
            fails.append("FAIL the case reads %d statistics but stat_reads.txt is missing"
                         % wanted)
        return 0
    count = 0
    for fields in read_lines(folder, "stat_reads.txt"):
        cycle = lock + int(fields[0])
        index = (int(fields[1], 16) - STAT_BASE) // 4
        value = int(fields[2], 16)
        count += 1
        if index not in STAT_NAMES:
            fails.append("FAIL stat_reads.txt: 0x%s is not a readout statistic" % fields[1])
            continue
        item = next((item for item in readouts
                     if item.segment.first <= cycle <= item.segment.last), None)
        window = range(max(0, cycle - STAT_WINDOW), cycle + 1)
        seen = {item.statistics(at)[index] for at in window} if item else {0}
        if value not in seen:
            fails.append("FAIL CHIP_STAT[%d] (%s) read %d at cycle %d, expected %s"
                         % (index, STAT_NAMES[index], value, cycle - lock,
                            " or ".join(str(v) for v in sorted(seen))))
    if count < wanted:
        fails.append("FAIL %d of %d statistics reads logged" % (count, wanted))
    return count


def compare_lane_statistics(folder, case, chip_model, lock, fails):
    """Reads of LANE_STAT that the testbench logged with the cycles that each access spans.

    The core samples a read between the first cycle of its setup phase and PREADY, and a lane's
    count reaches the register a fixed number of cycles after its cause, which we allow up to
    LANE_STAT_LAG. A value that the model shows on any cycle of that window is accepted, so a
    change is pinned to the cycle exactly where no other value falls in the window."""
    wanted = sum(1 for item in case.get("checks", []) if item.get("op") == "ls")
    path = os.path.join(folder, "lane_stat_reads.txt")
    if not os.path.exists(path):
        if wanted:
            fails.append("FAIL the case reads %d lane statistics but lane_stat_reads.txt is "
                         "missing" % wanted)
        return 0
    count = 0
    for fields in read_lines(folder, "lane_stat_reads.txt"):
        first, last = lock + int(fields[0]), lock + int(fields[1])
        offset = int(fields[2], 16) - LANE_STAT_BASE
        lane, index = offset >> 5, (offset & 0x1F) >> 2
        value = int(fields[3], 16)
        count += 1
        seen = sorted({chip_model.lane_stat(lane, index, at)
                       for at in range(first - LANE_STAT_LAG, last + 1)})
        print("LANE_STAT[%d][%d] (%s) read 0x%x on cycles %d to %d, model %s"
              % (lane, index, LANE_STAT_NAMES[index], value, first - lock, last - lock,
                 " or ".join("0x%x" % v for v in seen)))
        if value not in seen:
            fails.append("FAIL LANE_STAT[%d][%d] (%s) read 0x%x on cycles %d to %d, expected %s"
                         % (lane, index, LANE_STAT_NAMES[index], value, first - lock,
                            last - lock, " or ".join("0x%x" % v for v in seen)))
    if count < wanted:
        fails.append("FAIL %d of %d lane statistics reads logged" % (count, wanted))
    return count


def case_expectations(case, readouts, fails):
    """Limits a case states for itself under "readout", checked on the model's records."""
    limits = case.get("readout", {})
    records = [record for item in readouts for record in item.records]
    expired = sum(1 for record in records if record.not_held and record.event is not None)
    overflow = sum(1 for record in records if record.overflow)
    refused = sum(len(item.refused) for item in readouts)
    full = sum(1 for record in records if record.full)
    for name, value in (("expired", expired), ("overflow", overflow), ("refused", refused),
                        ("full", full)):
        if "max_" + name in limits and value > limits["max_" + name]:
            fails.append("FAIL %d %s records, the case allows %d"
                         % (value, name, limits["max_" + name]))
        if "min_" + name in limits and value < limits["min_" + name]:
            fails.append("FAIL %d %s records, the case needs %d"
                         % (value, name, limits["min_" + name]))
    if limits.get("targets_full"):
        for record in records:
            if record.event is not None and not record.full:
                fails.append("FAIL event number %d has a target event but a short record"
                             % record.number)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check the readout of a top-level run")
    parser.add_argument("folder")
    parser.add_argument("--plan", help="skews and faults that the testbench set itself")
    args = parser.parse_args(argv)

    fails = []
    try:
        plan = read_plan(args.plan) if args.plan else None
        case, info, readouts, transfers, throttle, chip_model = expected(args.folder, plan)
    except (CheckError, OSError, ValueError, IndexError, KeyError) as error:
        print("FAIL readout check: %s" % error)
        return 1

    compare_packets(readouts, transfers, info["cycles"], fails)
    lost, duplicated = lost_and_duplicated(readouts, transfers, info["cycles"])
    for name, value in (("lost", lost), ("duplicated", duplicated)):
        if value:
            fails.append("FAIL %d %s records" % (value, name))
    high = compare_throttle(readouts, info["resets"], info["lock_cycle"], throttle, fails)
    case_expectations(case, readouts, fails)
    reads = compare_statistics(args.folder, case, readouts, info["lock_cycle"], fails)
    reads += compare_lane_statistics(args.folder, case, chip_model, info["lock_cycle"], fails)
    if not throttle:
        fails.append("FAIL throttle.txt is empty")

    for line in fails[:FAIL_LINES]:
        print(line)
    if fails:
        print("FAIL readout: %d mismatches" % len(fails))
        return 1

    stats = readout.Statistics()
    for item in readouts:
        for name in ("accepted", "throttled", "refused", "not_held", "overflow", "full", "short"):
            setattr(stats, name, getattr(stats, name) + getattr(item.stats, name))
    l1as = sum(int(fields[2]) for fields in read_lines(args.folder, "l1a_sent.txt"))
    print("PASS readout")
    print("records full %d short %d overflow %d not held %d refused %d throttled %d"
          % (stats.full, stats.short, stats.overflow, stats.not_held, stats.refused,
             stats.throttled))
    print("l1as %d lost %d duplicated %d" % (l1as, lost, duplicated))
    print("throttle high on %d of %d crossings (%.4f)"
          % (high, len(throttle), high / len(throttle)))
    print("throttle rises %d" % throttle_rises(throttle))
    print("throttle terms derandomizer %d queue %d backlog %d" % tuple(throttle_causes(readouts)))
    if reads:
        print("statistics reads %d" % reads)
    return 0


if __name__ == "__main__":
    sys.exit(main())
