"""Writes a top-level case with the model, plus the testbench's own checks and event counts."""
import argparse
import json
import os
import pickle
import sys

from abd_model import chip, run, stimulus


def cycle_of(item, lock_cycle):
    if "cycle" in item:
        return item["cycle"]
    return lock_cycle + 9 * item["crossing"] + item.get("offset", 0)


def read_plan(path):
    """Skews and lane faults that a directed test sets in the testbench, as it listed them."""
    plan = {"skew": {}, "faults": []}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "skew":
                plan["skew"][int(fields[1])] = int(fields[2])
            elif fields[0] == "fault":
                plan["faults"].append({"event": int(fields[1]), "lane": int(fields[2]),
                                       "kind": fields[3], "word": int(fields[4]),
                                       "cycles": int(fields[5])})
    return plan


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the files of one top-level case")
    parser.add_argument("case")
    parser.add_argument("folder")
    parser.add_argument("--plan", help="skews and faults listed by a directed test")
    args = parser.parse_args(argv)

    with open(args.case) as handle:
        case = json.load(handle)
    if os.environ.get("TOP_LATENCY"):
        case.setdefault("config", {})["latency"] = int(os.environ["TOP_LATENCY"])
    plan = read_plan(args.plan) if args.plan else None
    scenario = stimulus.build(case, plan)
    lock = scenario.lock_cycle

    # Core resets are not part of the model's case keys yet, so they are added here
    for item in case.get("resets", []):
        first = cycle_of(item, lock)
        scenario.stimulus.resets.append((first, first + item["cycles"] - 1))

    model = chip.run(scenario.stimulus)
    run.write_files(scenario, model, args.folder)

    # The readout check after the run reuses this model run instead of repeating it
    try:
        with open(os.path.join(args.folder, "model.pickle"), "wb") as handle:
            pickle.dump(model, handle, protocol=pickle.HIGHEST_PROTOCOL)
    except (pickle.PicklingError, TypeError, AttributeError) as error:
        os.remove(os.path.join(args.folder, "model.pickle"))
        print("model run not saved (%s), the readout check repeats it" % error)

    # The readout check rebuilds the case from the same description and plan
    with open(os.path.join(args.folder, "case.json"), "w") as handle:
        json.dump(case, handle, indent=1)

    with open(os.path.join(args.folder, "checks.txt"), "w") as handle:
        for item in case.get("checks", []):
            handle.write("%d %s %04x %08x %08x\n" % (
                cycle_of(item, lock), item["op"], int(str(item.get("addr", 0)), 0),
                int(str(item.get("data", 0)), 0), int(str(item.get("mask", "0xffffffff")), 0)))

    with open(os.path.join(args.folder, "events.txt"), "w") as handle:
        for event in model.events:
            if event.clusters is None:
                continue
            ids = event.clusters.ids
            handle.write("%d %d %d %d %d\n" % (
                event.seq, event.frame, len(ids), sum(1 for index in ids if index >= 0),
                sum(total.count for total in event.clusters.sums)))

    print("%s: %d cycles, %d frames, %d output words, lock at cycle %d" % (
        os.path.basename(args.case), scenario.stimulus.cycles, len(model.events),
        len(model.out), lock))
    return 0


if __name__ == "__main__":
    sys.exit(main())
