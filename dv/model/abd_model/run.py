import argparse
import json
import os
import sys

from . import chip, stimulus
from .config import LANES

CASES = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")


def load_case(name):
    path = name if os.path.exists(name) else os.path.join(CASES, name + ".json")
    with open(path) as handle:
        return json.load(handle)


def write_files(scenario, model, folder):
    stim = scenario.stimulus
    os.makedirs(folder, exist_ok=True)

    with open(os.path.join(folder, "lanes.hex"), "w") as handle:
        for cycle in range(stim.cycles):
            valid = 0
            data = []
            for lane in reversed(range(LANES)):
                value = stim.lanes[lane].get(cycle)
                valid = (valid << 1) | (value is not None)
                data.append("%016x" % (value or 0))
            handle.write("%04x%s\n" % (valid, "".join(data)))

    with open(os.path.join(folder, "fc.hex"), "w") as handle:
        for cycle in range(stim.cycles):
            command = stim.fc.get(cycle)
            value = 0
            if command is not None:
                bc0, l1a, resync = command
                value = 1 | (bc0 << 1) | (l1a << 2) | (resync << 3)
            handle.write("%x\n" % value)

    with open(os.path.join(folder, "apb.txt"), "w") as handle:
        for cycle, addr, data, accepted in model.apb_results:
            handle.write("%d %04x %08x %d\n" % (cycle, addr, data, 0 if accepted else 1))

    with open(os.path.join(folder, "expected.hex"), "w") as handle:
        for cycle, value, sof in model.out:
            handle.write("%08x %d %064x\n" % (cycle, int(sof), value))

    with open(os.path.join(folder, "case.txt"), "w") as handle:
        handle.write("cycles %d\n" % stim.cycles)
        handle.write("lock_cycle %d\n" % scenario.lock_cycle)
        handle.write("frames %d\n" % len(model.events))
        handle.write("words %d\n" % len(model.out))
        for first, last in stim.resets:
            handle.write("reset %d %d\n" % (first, last))


def summary(model):
    lines = []
    for event in model.events:
        if event.header is None:
            continue
        h = event.header
        lines.append("seq %d bunch %d orbit %d P %d frame %d cells %d seeds %d sent %d flags 0x%03x"
                     % (h.seq, h.bunch, h.orbit, h.p, event.frame, len(event.clusters.cells),
                        h.clusters, h.sent, h.flags))
    return lines


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write stimulus and expected frames of a case")
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--verbose", action="store_true")
    args = parser.parse_args(argv)

    scenario = stimulus.build(load_case(args.case))
    model = chip.run(scenario.stimulus)
    write_files(scenario, model, args.out)
    if args.verbose:
        print("\n".join(summary(model)))
    print("%s: %d cycles, %d frames, %d output words" % (args.case, scenario.stimulus.cycles,
                                                        len(model.events), len(model.out)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
