"""Cycle-by-cycle stimulus and expected frames for the output unit testbench."""

import pathlib
import sys
import types

import numpy as np
from abd_model import output

FRAME_LEAD = 4          # frame start to header at the port
END_MARGIN = 5          # the event end comes at least this many cycles before the frame start
CHIP_STAT_BASE = 0x280
STAT_TRUNCATED = 6
STAT_LATE = 7
CS_P, CS_OUT_COUNT, CS_OUT_THRESHOLD, CS_TIME_MODE = (0, 5), (12, 8), (99, 29), (134, 1)
CS_SPLIT_MODE = (135, 1)


def scalars(p, out_count, threshold, time_mode=0, split_mode=0):
    word = p << CS_P[0]
    word |= out_count << CS_OUT_COUNT[0]
    word |= threshold << CS_OUT_THRESHOLD[0]
    word |= time_mode << CS_TIME_MODE[0]
    word |= split_mode << CS_SPLIT_MODE[0]
    return word


class Timeline:
    def __init__(self):
        self.lines = []
        self.expected = []
        self.truncated = 0
        self.ends = []
        self.frame_ends = []
        self.time_mode_headers = [0, 0]
        self.split_mode_headers = [0, 0]
        self.early = dict(clusters_before_tags=0, end_before_tags=0, empty=0, during_frame=0)

    def extend(self, cycles):
        while len(self.lines) < cycles:
            self.lines.append(dict(rst=0, unp=None, prp=None, end=None, frm=None, cfg=None,
                                   scalars=self.lines[-1]["scalars"] if self.lines else (0, 0),
                                   stat_clear=0))
            self.expected.append((0, 0, 0, 0, 0))

    def at(self, cycle):
        self.extend(cycle + 1)
        return self.lines[cycle]


def cluster_energies(rng, count, mode):
    if mode == "ties":
        return [int(e) for e in rng.choice([0, 5, 1000, 1000, 77777, 1 << 20], count)]
    if mode == "max":
        return [int(e) for e in rng.integers((1 << 29) - 40, 1 << 29, count)]
    values = rng.integers(0, 1 << 29, count) >> rng.integers(0, 28, count)
    return [int(v) for v in values]


def groups_of(rng, count):
    groups = []
    base = 0
    while base < count:
        size = 4 if rng.random() < 0.7 else int(rng.integers(1, 5))
        size = min(size, count - base)
        groups.append((base, size))
        base += size
    return groups


def segment(rng, timeline, start, p, latency, events, config, mode, epoch_mode, seq, early=False,
            time_modes=(0, 0), split_modes=(0, 0)):
    """Back-to-back events at period 9P; config maps epoch to (out_count, threshold).

    time_modes and split_modes hold the TIME_MODE and SPLIT_MODE of the two banks, which the header
    of each event carries.

    With early set, clusters and the event end may come before the tags, as soon as the previous
    event has ended, as they do when seeds lie in the first rows.
    """
    timeline.extend(start)
    for cycle in range(start, start + events * 9 * p + latency + 9 * p + 10):
        timeline.at(cycle)["scalars"] = (scalars(p, *config[0], time_modes[0], split_modes[0]),
                                         scalars(p, *config[1], time_modes[1], split_modes[1]))
    previous_end = start
    frame_starts = []
    for event in range(events):
        last_word = start + event * 9 * p
        frame_start = last_word + latency - FRAME_LEAD
        epoch = event % 2 if epoch_mode == "alternate" else int(rng.integers(0, 2)) if epoch_mode == "random" else 0
        out_count, threshold = config[epoch]
        if early:
            count = int(rng.choice([0, 0, 1, 4, 13, 44, 100, 128]))
        elif mode in ("full", "max"):
            count = 128
        else:
            count = int(rng.choice([0, 1, 2, 3, 7, 16, 53, 100, 127, 128]))
        energies = cluster_energies(rng, count, "ties" if mode == "ties" or rng.random() < 0.3 else mode)
        unclustered = int(rng.integers(0, 1 << 20))
        total = sum(energies) + unclustered
        unp_flags = int(rng.integers(0, 1 << 10)) & ~((1 << 7) | (1 << 9))
        prp_flags = int(rng.integers(0, 1 << 10)) & ~((1 << 7) | (1 << 9))
        tags = dict(seq=seq, epoch=epoch, p=p, bunch=int(rng.integers(0, 1 << 12)),
                    orbit=int(rng.integers(0, 1 << 32)), total=total, flags=unp_flags,
                    usable=int(rng.integers(0, 1 << 16)), errors=int(rng.integers(0, 1 << 16)))
        timeline.at(last_word)["unp"] = tags

        # Clusters between the previous event end and this one
        end = frame_start - END_MARGIN - int(rng.integers(0, 3))
        first = max(last_word + 1, previous_end + 1)
        groups = groups_of(rng, count)
        if early:
            # The event that shares the energy bank takes its sum three cycles after its end
            bank_free = timeline.ends[-2] + 4 if len(timeline.ends) >= 2 else start
            first = max(last_word - 9 * p + 21, previous_end + 1, bank_free)
            lowest_end = first + len(groups)
            if rng.random() < 0.5:
                end = min(end, lowest_end + int(rng.integers(0, 12)))
            else:
                end = int(rng.integers(min(lowest_end, end), end + 1))
        room = end - first - len(groups)
        assert room >= 0, "no room for the clusters of an event"
        cycle = first + int(rng.integers(0, min(room, 8) + 1)) if room else first
        records = []
        for index, energy in enumerate(energies):
            lanes = [int(v) for v in rng.integers(0, 1 << 63, 4, dtype=np.int64)]
            lanes[0] = (1 << 63) | (index << 56) | ((lanes[0] & 0x1FFF) << 32) | energy
            records.append(output.lanes_to_word(lanes))
        for base, size in groups:
            slack = end - cycle - (len(groups) - groups.index((base, size)))
            if slack > 0 and rng.random() < 0.3:
                cycle += int(rng.integers(1, min(slack, 3) + 1))
            timeline.at(cycle)["prp"] = dict(seq=seq, base=base, lanes=(1 << size) - 1,
                                             records=records[base:base + size])
            cycle += 1
        assert cycle <= end
        timeline.at(end)["end"] = dict(seq=seq, count=count & 0xFF, unclustered=unclustered, flags=prp_flags)
        if early:
            first_cluster = min((c for c in range(first, end) if timeline.lines[c]["prp"]), default=end)
            timeline.early["clusters_before_tags"] += int(count > 0 and first_cluster < last_word)
            timeline.early["end_before_tags"] += int(end < last_word)
            timeline.early["empty"] += int(count == 0)
            timeline.early["during_frame"] += int(count > 0 and bool(timeline.frame_ends) and
                                                  first_cluster < timeline.frame_ends[-1])
        previous_end = end
        timeline.ends.append(end)
        timeline.at(frame_start)["frm"] = seq
        frame_starts.append(frame_start)

        # Expected frame from the reference selection
        sums = [types.SimpleNamespace(E=energy) for energy in energies]
        cfg = types.SimpleNamespace(out_count=out_count, p=p, out_threshold=threshold)
        selection = output.select(sums, cfg)
        sent_energy = sum(energies[index] for index in selection.sent)
        assert sent_energy + selection.not_sent + unclustered == total
        header = output.FrameHeader(
            epoch=epoch, p=p, bunch=tags["bunch"], seq=seq, n=selection.n,
            flags=unp_flags | prp_flags | (int(selection.truncated) << 7), orbit=tags["orbit"],
            clusters=count & 0xFF, eligible=selection.eligible, sent=len(selection.sent),
            total=total, unclustered=unclustered, not_sent=selection.not_sent,
            usable=tags["usable"], error_lanes=tags["errors"], time_mode=time_modes[epoch],
            split_mode=split_modes[epoch])
        timeline.truncated += int(selection.truncated)
        header_cycle = frame_start + FRAME_LEAD
        timeline.frame_ends.append(header_cycle + selection.n)
        timeline.extend(header_cycle + selection.n + 1)
        timeline.expected[header_cycle] = (1, 1, output.header_word(header), 0, 0)
        timeline.time_mode_headers[time_modes[epoch]] += 1
        timeline.split_mode_headers[split_modes[epoch]] += 1
        for slot in range(selection.n):
            word = records[selection.sent[slot]] if slot < len(selection.sent) else 0
            timeline.expected[header_cycle + 1 + slot] = (1, 0, word, 0, 0)
        seq = (seq + 1) & 0xFFFF
    return start + events * 9 * p + latency + 10, seq, frame_starts


def reset_cut(timeline, cycle, length):
    """A core reset in mid-traffic: every event in flight is lost and its frame is cut."""
    for index in range(cycle, len(timeline.lines)):
        line = timeline.lines[index]
        line.update(unp=None, prp=None, end=None, frm=None, cfg=None)
        line["rst"] = int(index < cycle + length)
        if index > cycle:
            timeline.expected[index] = (0, 0, 0, 0, 0)
    timeline.truncated = 0


def stat_reads(timeline, cycle, address_offsets, truncated):
    for offset in address_offsets:
        timeline.at(cycle)["cfg"] = (1, 0, CHIP_STAT_BASE + offset)
        hit = offset in (STAT_TRUNCATED, STAT_LATE)
        data = truncated if offset == STAT_TRUNCATED else 0
        timeline.extend(cycle + 2)
        valid, sof, word, _, _ = timeline.expected[cycle + 1]
        timeline.expected[cycle + 1] = (valid, sof, word, int(hit), data)
        cycle += 2
    return cycle


def main():
    out = pathlib.Path(sys.argv[1])
    # Seed 1 gives the stimulus that CI has always run
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = np.random.default_rng(10 + seed)
    timeline = Timeline()
    seq = 0xFFFC

    # Reset, then the cases of the design review with the frame still sending two events later
    timeline.extend(4)
    for cycle in range(4):
        timeline.at(cycle)["rst"] = 1
    cycle, seq, _ = segment(rng, timeline, 20, 6, 126, 14, {0: (53, 0), 1: (53, 0)}, "full", "none", seq)
    cycle, seq, _ = segment(rng, timeline, cycle, 12, 126, 10, {0: (128, 0), 1: (128, 0)}, "full", "none", seq)
    cycle = stat_reads(timeline, cycle, (STAT_TRUNCATED, STAT_LATE, 5), timeline.truncated)

    # Reset alone between segments, then random counts, thresholds and ties on both epochs
    for offset in range(3):
        timeline.at(cycle + offset)["rst"] = 1
    timeline.truncated = 0
    cycle += 10
    cycle, seq, _ = segment(rng, timeline, cycle, 24, 90, 12, {0: (128, 1000), 1: (5, 0)}, "random", "alternate", seq)

    # Reset in mid-traffic, ten cycles into a frame, with a statistics read right after it
    cycle, seq, starts = segment(rng, timeline, cycle, 6, 126, 8, {0: (53, 0), 1: (53, 0)}, "full", "none", seq)
    cut = starts[5] + FRAME_LEAD + 10
    reset_cut(timeline, cut, 3)
    cycle = stat_reads(timeline, cut + 3, (STAT_TRUNCATED,), 0) + 20

    cycle, seq, _ = segment(rng, timeline, cycle, 9, 100, 12, {0: (0, 0), 1: (1, 1 << 20)}, "ties", "random", seq)
    cycle, seq, _ = segment(rng, timeline, cycle, 15, 110, 12, {0: (127, 6), 1: (100, 77777)}, "ties", "random", seq)
    cycle = stat_reads(timeline, cycle, (STAT_TRUNCATED,), timeline.truncated)
    timeline.at(cycle)["stat_clear"] = 1
    timeline.truncated = 0
    cycle += 2
    cycle, seq, _ = segment(rng, timeline, cycle, 6, 70, 10, {0: (128, 0), 1: (16, 1 << 28)}, "max", "random", seq)
    cycle, seq, _ = segment(rng, timeline, cycle, 7, 126, 10, {0: (62, 3), 1: (40, 1000)}, "random", "random", seq)

    # Clusters and event ends ahead of the tags, and events with no cluster
    cycle, seq, _ = segment(rng, timeline, cycle, 12, 60, 12, {0: (128, 0), 1: (128, 0)}, "random", "none", seq,
                            early=True)
    cycle, seq, _ = segment(rng, timeline, cycle, 6, 126, 14, {0: (53, 0), 1: (53, 0)}, "random", "none", seq,
                            early=True)
    cycle, seq, _ = segment(rng, timeline, cycle, 24, 90, 12, {0: (128, 1000), 1: (5, 1 << 20)}, "random",
                            "alternate", seq, early=True)

    # OUT_COUNT above 128 on both epochs, capped at 128 slots
    cycle, seq, _ = segment(rng, timeline, cycle, 24, 90, 4, {0: (200, 0), 1: (255, 0)}, "full", "alternate", seq)
    timeline.at(cycle)["cfg"] = (1, 1, CHIP_STAT_BASE + STAT_TRUNCATED)
    timeline.extend(cycle + 2)
    timeline.expected[cycle + 1] = (0, 0, 0, 1, 0)
    cycle = stat_reads(timeline, cycle + 2, (STAT_TRUNCATED, STAT_LATE), timeline.truncated)

    # TIME_MODE set in one bank and then in both, with the epoch chosen at random
    cycle += 20
    cycle, seq, _ = segment(rng, timeline, cycle, 6, 126, 12, {0: (53, 0), 1: (20, 1000)}, "random", "random", seq,
                            time_modes=(1, 0))
    cycle, seq, _ = segment(rng, timeline, cycle, 12, 100, 8, {0: (128, 0), 1: (128, 0)}, "random", "alternate",
                            seq, early=True, time_modes=(0, 1))
    cycle, seq, _ = segment(rng, timeline, cycle, 24, 90, 4, {0: (128, 0), 1: (128, 0)}, "full", "alternate", seq,
                            time_modes=(1, 1))

    # SPLIT_MODE set in one bank, then in the other beside TIME_MODE, then in both
    cycle += 20
    cycle, seq, _ = segment(rng, timeline, cycle, 6, 126, 12, {0: (53, 0), 1: (20, 1000)}, "random", "random", seq,
                            split_modes=(0, 1))
    cycle, seq, _ = segment(rng, timeline, cycle, 12, 100, 8, {0: (128, 0), 1: (128, 0)}, "random", "alternate",
                            seq, early=True, time_modes=(0, 1), split_modes=(1, 0))
    cycle, seq, _ = segment(rng, timeline, cycle, 9, 126, 6, {0: (80, 0), 1: (80, 0)}, "random", "random", seq,
                            time_modes=(1, 1), split_modes=(1, 1))
    timeline.extend(cycle + 20)

    lines = []
    for line in timeline.lines:
        unp = line["unp"] or dict(seq=0, epoch=0, p=0, bunch=0, orbit=0, total=0, flags=0, usable=0, errors=0)
        prp = line["prp"] or dict(seq=0, base=0, lanes=0, records=[])
        end = line["end"] or dict(seq=0, count=0, unclustered=0, flags=0)
        records = sum(record << (256 * k) for k, record in enumerate(prp["records"]))
        cfg = line["cfg"] or (0, 0, 0)
        lines.append(" ".join("%x" % value for value in (
            line["rst"],
            int(line["unp"] is not None), unp["seq"], unp["epoch"], unp["p"], unp["bunch"], unp["orbit"],
            unp["total"], unp["flags"], unp["usable"], unp["errors"],
            int(line["prp"] is not None), prp["seq"], prp["base"], prp["lanes"], records,
            int(line["end"] is not None), end["seq"], end["count"], end["unclustered"], end["flags"],
            int(line["frm"] is not None), line["frm"] or 0,
            line["scalars"][0], line["scalars"][1], cfg[0], cfg[1], cfg[2], line["stat_clear"])))
    (out / "out_stimulus.txt").write_text("\n".join(lines) + "\n")
    (out / "out_expected.txt").write_text(
        "\n".join("%x %x %x %x %x" % item for item in timeline.expected) + "\n")
    frames = sum(1 for item in timeline.expected if item[1])
    print("%d cycles, %d frames" % (len(lines), frames))
    print("early events: " + ", ".join("%s %d" % item for item in timeline.early.items()))
    print("headers with TIME_MODE clear %d, set %d" % tuple(timeline.time_mode_headers))
    print("headers with SPLIT_MODE clear %d, set %d" % tuple(timeline.split_mode_headers))


if __name__ == "__main__":
    main()
