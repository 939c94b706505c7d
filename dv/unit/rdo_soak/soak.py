import argparse
import json
import os
import sys

from abd_model import chip, readout, readout_check, stimulus
from abd_model.config import Config
from abd_model.run import RDO_READY_MODES

LOCK = 40                   # t0 of crossing 0 in testbench cycles
DRAIN_MAX = 20000           # crossings after the last L1A before the run gives up on the port


# TEMPLATES
def templates_of(case):
    """Frames and towers of the case's events from a short chip model run."""
    specs = case["events"]
    p = case["config"]["p"]
    short = {"config": case["config"], "events": specs, "crossings": p * (len(specs) + 2) + 40}
    model = chip.run(stimulus.build(short).stimulus)
    events = [event for event in model.events if event.words is not None][:len(specs)]
    if len(events) < len(specs):
        raise readout_check.CheckError("the chip model formed %d of %d template frames"
                                       % (len(events), len(specs)))
    return [readout.template_of(event) for event in events]


def settings_of(case):
    """The testbench writes no register, so rdo keeps the reset L1A latency and throttle depth."""
    cfg = Config.from_dict(case["config"])
    reset = Config()
    if (cfg.l1a_latency, cfg.throttle_depth) != (reset.l1a_latency, reset.throttle_depth):
        raise readout_check.CheckError("a soak case must keep the reset L1A_LATENCY and "
                                       "THROTTLE_DEPTH")
    l1a = case["l1a"]
    ready = case["rdo_ready"]
    return cfg, [
        ("lock", LOCK), ("p", cfg.p), ("orbit_length", cfg.orbit_length),
        ("latency", cfg.latency), ("rate_khz", l1a.get("rate_khz", 750)),
        ("l1a_seed", l1a["seed"]), ("delay", l1a.get("delay", 2)),
        ("first", l1a.get("first", 0)), ("count", l1a["count"]), ("drain_max", DRAIN_MAX),
        ("rdo_mode", RDO_READY_MODES[ready["mode"]]), ("rdo_seed", ready["seed"]),
        ("rdo_duty", round(1000 * ready["duty"])),
        ("rdo_stall_max", ready.get("stall_max", 0)),
        ("rdo_stall_every", ready.get("stall_every", 0)),
    ]


# WRITE
def write(case_path, folder):
    with open(case_path) as handle:
        case = json.load(handle)
    cfg, settings = settings_of(case)
    templates = templates_of(case)
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "case.json"), "w") as handle:
        json.dump(case, handle, indent=1)
    with open(os.path.join(folder, "case.txt"), "w") as handle:
        for key, value in settings:
            handle.write("%s %d\n" % (key, value))
        handle.write("templates %d\n" % len(templates))

    # One template: its N and sent counts, non-zero count and saturation, the frame header and
    # N slots as 256-bit words, then 32 tower rows of 64 sums
    with open(os.path.join(folder, "templates.txt"), "w") as handle:
        for template in templates:
            towers = template.towers
            handle.write("template %d %d %d %d\n" % (len(template.words) - 1, template.sent,
                                                     towers.nonzero, int(towers.saturated)))
            for word in template.words:
                handle.write("%064x\n" % word)
            for row in range(32):
                value = 0
                for index, total in enumerate(towers.sums[64 * row:64 * row + 64]):
                    value |= total << (16 * index)
                handle.write("%0256x\n" % value)
    print("%s: P = %d, %d templates of %s words, %d L1As from crossing %d" % (
        os.path.basename(case_path), cfg.p, len(templates),
        "/".join(str(len(t.words)) for t in templates), case["l1a"]["count"],
        case["l1a"].get("first", 0)))
    return 0


# CHECK
def check(folder):
    fails = []
    try:
        case = readout_check.load_case(folder)
        cfg, _ = settings_of(case)
        templates = templates_of(case)
        end = int(readout_check.read_lines(folder, "end.txt")[0][1])
        cycles = LOCK + 9 * end
        slots = {LOCK + 9 * int(fields[0]): (int(fields[1]), int(fields[2]))
                 for fields in readout_check.read_lines(folder, "l1a_sent.txt")}
        transfers = [(LOCK + int(fields[0]), int(fields[1], 16), int(fields[2]))
                     for fields in readout_check.read_lines(folder, "rdo_words.txt")]
        throttle = [(int(fields[0]), int(fields[1]))
                    for fields in readout_check.read_lines(folder, "throttle.txt")]
        logged = [(int(fields[0]), int(fields[1]))
                  for fields in readout_check.read_lines(folder, "events.txt")]
        reads = [(int(fields[0]), int(fields[1]))
                 for fields in readout_check.read_lines(folder, "stat_reads.txt")]
    except (readout_check.CheckError, OSError, ValueError, IndexError, KeyError) as error:
        print("FAIL readout check: %s" % error)
        return 1

    segment = readout.standalone_segment(templates, cfg.p, cfg.latency, cfg.orbit_length,
                                         LOCK, cycles - 1, cfg)
    result = readout.Readout(segment, readout.Port(transfers))
    result.run(slots)

    # The testbench's own slots must be the model's
    planned = [((slot - LOCK) // 9, held.seq) for slot, held in sorted(segment.events.items())]
    if logged[:len(planned)] != planned:
        fails.append("FAIL the testbench's event slots differ from the model's")

    readout_check.compare_packets([result], transfers, cycles, fails)
    high = readout_check.compare_throttle([result], [], LOCK, throttle, fails)
    readout_check.case_expectations(case, [result], fails)
    if len(throttle) != end:
        fails.append("FAIL %d throttle samples for %d crossings" % (len(throttle), end))

    lost, duplicated = readout_check.lost_and_duplicated([result], transfers, cycles)
    stats = result.stats
    l1as = sum(l1a for _, l1a in slots.values())
    for name, value in (("lost", lost), ("duplicated", duplicated), ("refused", stats.refused),
                        ("overflow", stats.overflow)):
        if value:
            fails.append("FAIL %d %s records" % (value, name))
    if stats.accepted + stats.refused != l1as:
        fails.append("FAIL %d records and %d refusals for %d L1As"
                     % (stats.accepted, stats.refused, l1as))
    if l1as < case["l1a"]["count"]:
        fails.append("FAIL %d L1As sent, the case asks for %d" % (l1as, case["l1a"]["count"]))

    # CHIP_STAT 9 to 15, read after the run
    final = result.statistics(cycles - 1)
    if len(reads) != len(readout_check.STAT_NAMES):
        fails.append("FAIL %d statistics reads logged" % len(reads))
    for index, value in reads:
        if final.get(index) != value:
            fails.append("FAIL CHIP_STAT[%d] (%s) reads %d, expected %s" % (
                index, readout_check.STAT_NAMES.get(index, "?"), value, final.get(index)))

    for line in fails[:readout_check.FAIL_LINES]:
        print(line)
    if fails:
        print("FAIL readout: %d mismatches" % len(fails))
        return 1
    print("PASS readout")
    print("records full %d short %d overflow %d not held %d refused %d throttled %d"
          % (stats.full, stats.short, stats.overflow, stats.not_held, stats.refused,
             stats.throttled))
    print("l1as %d lost %d duplicated %d" % (l1as, lost, duplicated))
    print("throttle high on %d of %d crossings (%.4f)" % (high, len(throttle), high / len(throttle)))
    print("throttle rises %d" % readout_check.throttle_rises(throttle))
    print("throttle terms derandomizer %d queue %d backlog %d"
          % tuple(readout_check.throttle_causes([result])))
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write or check an rdo soak run")
    parser.add_argument("action", choices=("write", "check"))
    parser.add_argument("paths", nargs="+")
    args = parser.parse_args(argv)
    if args.action == "write":
        return write(args.paths[0], args.paths[1])
    return check(args.paths[0])


if __name__ == "__main__":
    sys.exit(main())
