"""Stimulus and expected records for the rdo acceptance test, from the Readout section of the
interface specification. The readout port is held not ready, so no word leaves the derandomizer
and O is the sum of the accepted record sizes."""

import argparse
import random

K = 16
R = 12288
A = 5
DERAND = 8192
M_MAX = 1030
C_MAX = 387
LAT = 500  # L1A_LATENCY after reset
DEPTH = 2  # THROTTLE_DEPTH after reset
P = 6
HEADER_DELAY = 9 * P + 120  # W_j - t0(X_j), the frame header cycle chosen by the test
TOWER_LEAD = 40  # first tower row, cycles before the frame header
ORBIT_LENGTH = 3564


def tower_words_and_scan(sums):
    nonzero = sum(1 for value in sums if value)
    if (nonzero + 1) // 2 >= 512:
        return nonzero, False, 512, 128
    carry = 0
    cycles = 0
    for group in range(128):
        entries = sum(1 for value in sums[16 * group:16 * group + 16] if value) + carry
        if group == 127:
            words, carry = (entries + 1) // 2, 0
        else:
            words, carry = entries // 2, entries % 2
        cycles += max(1, (words + 3) // 4)
    return nonzero, True, (nonzero + 1) // 2, cycles


def make_events(rng, crossings):
    events = []
    row = 0
    for seq, crossing in enumerate(range(0, crossings, P)):
        kind = rng.random()
        sums = [0] * 2048
        if kind < 0.05:
            towers = rng.sample(range(2048), rng.randint(1023, 2048))
        elif kind < 0.1:
            # A full last group behind an odd carry, the three-cycle group
            towers = list(range(2032, 2048)) + rng.sample(range(2032), 2 * rng.randint(0, 200) + 1)
        elif kind < 0.15:
            towers = []
        else:
            towers = rng.sample(range(2048), rng.randint(1, 300))
        for tower in towers:
            sums[tower] = rng.choice([1, rng.randint(1, 0xFFFF), 0xFFFF])
        sent = rng.choice([0, 1, rng.randint(0, 53), 53])
        nonzero, sparse, tower_words, scan = tower_words_and_scan(sums)
        events.append({
            "seq": seq, "crossing": crossing, "epoch": 0, "sent": sent, "sums": sums,
            "saturated": rng.random() < 0.2, "nonzero": nonzero, "sparse": sparse,
            "start": row % 16384, "time": 9 * crossing + HEADER_DELAY,
            "payload": 4 + 4 * sent + tower_words, "copy": 1 + (1 + sent) + scan,
        })
        row += 1 + sent
    return events


def l1a_crossings(rng, crossings):
    chosen = {100, LAT - 1, LAT, LAT + 1}
    chosen.update(range(LAT + 6, LAT + 60, 6))
    chosen.update(range(LAT + 100, LAT + 180))  # every crossing, past K and past throttle
    chosen.update(range(LAT + 300, LAT + 560, 6))  # node events only, filling O
    chosen.update(rng.sample(range(LAT, crossings - 50), 30))
    return sorted(x for x in chosen if x < crossings - 50)


def decide(events, l1as):
    by_crossing = {event["crossing"]: event for event in events}
    accepted = []  # (a, size, end)
    outcomes = []
    lost = False
    for number, crossing in enumerate(l1as):
        c = 9 * crossing + 3
        a = 9 * crossing + A
        before = [record for record in accepted if record[0] < c]
        occupancy = sum(record[1] for record in before)
        queued = sum(1 for record in before if record[2] >= c)
        finish = max((record[2] for record in before), default=-1) + 1 if before else 0
        if queued == K or DERAND - occupancy < 2:
            outcomes.append((crossing, None))
            lost = True
            continue
        event = by_crossing.get(crossing - LAT) if crossing >= LAT else None
        if event is not None and a < event["time"] + 9 * P:
            event = None
        full = overflow = False
        if event is None or a + event["copy"] - event["time"] > R:
            held = False
        else:
            held = True
            full = (DERAND - occupancy >= 2 + event["payload"]
                    and max(a + 1, finish) + event["copy"] - 1 - event["time"] <= R)
            overflow = not full
        size = 2 + event["payload"] if full else 2
        copy = event["copy"] if full else 1
        start = max(a + 1, finish)
        accepted.append((a, size, start + copy - 1))
        header = (0x5A << 56) | (int(full) << 55) | (int(not held) << 54)
        header |= int(full and event["saturated"]) << 53
        header |= int(full and event["sparse"]) << 52
        header |= int(overflow) << 51 | int(lost) << 50
        header |= (number & 0xFFFFFF) << 24 | (crossing % ORBIT_LENGTH) << 12
        header |= event["payload"] if full else 0
        tag = (crossing // ORBIT_LENGTH) << 32
        if event is not None:
            tag |= event["seq"] << 16 | event["epoch"] << 15
        if full:
            tag |= event["nonzero"]
        lost = False
        outcomes.append((crossing, {
            "header": header, "tag": tag,
            "start": event["start"] if event is not None else 0,
            "sent": event["sent"] if event is not None else 0,
            "slot": event["seq"] % 256 if event is not None else 0,
            "copy": copy, "full": full, "held": held, "overflow": overflow,
        }))
    return outcomes, accepted


def throttle(accepted, crossings):
    levels = []
    for crossing in range(crossings - 1):
        c = 9 * crossing + 7
        before = [record for record in accepted if record[0] < c]
        occupancy = sum(record[1] for record in before)
        queued = sum(1 for record in before if record[2] >= c)
        finish = max((record[2] for record in before), default=-1) + 1 if before else 0
        backlog = max(0, finish - c)
        high = (DERAND - occupancy < (DEPTH + 1) * M_MAX or K - queued < DEPTH + 1
                or backlog > R - 9 * LAT - (DEPTH + 1) * C_MAX)
        levels.append((crossing + 1, int(high)))
    return levels


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--crossings", type=int, default=1400)
    arguments = parser.parse_args()
    rng = random.Random(arguments.seed)
    crossings = arguments.crossings
    events = make_events(rng, crossings)
    l1as = l1a_crossings(rng, crossings)
    outcomes, accepted = decide(events, l1as)
    levels = throttle(accepted, crossings)

    # Actions in port cycles, t0(X) = 9X; the testbench adds its own offset
    actions = []
    for crossing in range(crossings):
        actions.append((9 * crossing + 2, 0, "P"))
    for event in events:
        if event["time"] + event["sent"] >= 9 * crossings:
            continue
        actions.append((9 * event["crossing"] + 2, 1, "S %x" % event["seq"]))
        for row in range(32):
            sums = event["sums"][64 * row:64 * row + 64]
            value = 0
            for index, total in enumerate(sums):
                value |= total << (16 * index)
            last = row == 31
            actions.append((event["time"] - TOWER_LEAD + row, 2, "T %x %x %x %x %0256x" % (
                event["seq"], row, event["nonzero"] if last else 0,
                int(last and event["saturated"]), value)))
        actions.append((event["time"], 3, "H %x %x %x %x" % (
            event["seq"], P, event["epoch"], event["sent"])))
        for row in range(event["sent"]):
            actions.append((event["time"] + 1 + row, 3, "C %x" % rng.getrandbits(64)))
    for number, crossing in enumerate(l1as):
        actions.append((9 * crossing + 2, 4, "L %x %x %x" % (
            crossing % ORBIT_LENGTH, crossing // ORBIT_LENGTH, number)))
    actions.sort(key=lambda action: (action[0], action[1]))
    with open(arguments.out + "/stimulus.txt", "w") as stimulus:
        for cycle, _, text in actions:
            stimulus.write("%d %s\n" % (cycle, text))
        stimulus.write("%d E\n" % (9 * crossings))

    with open(arguments.out + "/records.txt", "w") as records:
        for crossing, record in outcomes:
            if record is None:
                continue
            records.write("%d %016x %016x %x %x %x %x\n" % (
                crossing, record["header"], record["tag"], record["start"], record["sent"],
                record["slot"], record["copy"]))
    with open(arguments.out + "/throttle.txt", "w") as handle:
        for crossing, level in levels:
            handle.write("%d %d\n" % (crossing, level))
    kept = [record for _, record in outcomes if record is not None]
    throttled_l1as = sum(1 for crossing, _ in outcomes if dict(levels).get(crossing, 1))
    counts = [
        len(kept), throttled_l1as, len(outcomes) - len(kept),
        sum(1 for record in kept if not record["held"]),
        sum(1 for record in kept if record["overflow"]), 0, 0,
    ]
    with open(arguments.out + "/stats.txt", "w") as handle:
        handle.write(" ".join("%d" % count for count in counts) + "\n")
    print("%d events, %d L1As: %d full, %d not held, %d overflow, %d refused" % (
        len(events), len(outcomes), sum(1 for record in kept if record["full"]), counts[3],
        counts[4], counts[2]))


if __name__ == "__main__":
    main()
