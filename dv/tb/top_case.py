"""Writes a top-level case with the model, plus the testbench's own checks and event counts."""
import json
import os
import sys

from abd_model import chip, run, stimulus


def cycle_of(item, lock_cycle):
    if "cycle" in item:
        return item["cycle"]
    return lock_cycle + 9 * item["crossing"] + item.get("offset", 0)


def main(path, folder):
    with open(path) as handle:
        case = json.load(handle)
    if os.environ.get("TOP_LATENCY"):
        case.setdefault("config", {})["latency"] = int(os.environ["TOP_LATENCY"])
    scenario = stimulus.build(case)
    lock = scenario.lock_cycle

    # Core resets are not part of the model's case keys yet, so they are added here
    for item in case.get("resets", []):
        first = cycle_of(item, lock)
        scenario.stimulus.resets.append((first, first + item["cycles"] - 1))

    model = chip.run(scenario.stimulus)
    run.write_files(scenario, model, folder)

    with open(os.path.join(folder, "checks.txt"), "w") as handle:
        for item in case.get("checks", []):
            handle.write("%d %s %04x %08x %08x\n" % (
                cycle_of(item, lock), item["op"], int(str(item.get("addr", 0)), 0),
                int(str(item.get("data", 0)), 0), int(str(item.get("mask", "0xffffffff")), 0)))

    with open(os.path.join(folder, "events.txt"), "w") as handle:
        for event in model.events:
            if event.clusters is None:
                continue
            ids = event.clusters.ids
            handle.write("%d %d %d %d %d\n" % (
                event.seq, event.frame, len(ids), sum(1 for index in ids if index >= 0),
                sum(total.count for total in event.clusters.sums)))

    print("%s: %d cycles, %d frames, %d output words, lock at cycle %d" % (
        os.path.basename(path), scenario.stimulus.cycles, len(model.events), len(model.out), lock))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2]))
