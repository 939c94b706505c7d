import argparse
import json
import os
import sys

from . import chip, stimulus

CASES = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")


def load_case(name):
    path = name if os.path.exists(name) else os.path.join(CASES, name + ".json")
    with open(path) as handle:
        return json.load(handle)


RDO_READY_MODES = {"always": 0, "random": 1, "bursty": 2, "stalls": 3}


def write_packets(scenario, handle):
    """The lane transactions: skews, lane faults and one packet per event slot."""
    handle.write("first_read %d\n" % scenario.first_read)
    handle.write("skew %s\n" % " ".join(str(value) for value in scenario.skew))
    for fault in scenario.faults:
        handle.write("fault %d %d %s %d %d\n" % (fault["event"], fault["lane"], fault["kind"],
                                                 fault.get("word", 0), fault.get("cycles", 1)))
    for txn in scenario.transactions:
        handle.write("packet %d %d %d %d\n" % (txn.index, txn.start, txn.p, txn.bunch))
        for lane, pairs in enumerate(txn.tc):
            if pairs:
                handle.write("tc %d %d %s\n" % (lane, len(pairs), " ".join(
                    "%08x %08x" % pair for pair in pairs)))
        handle.write("towers %d%s\n" % (len(txn.towers), "".join(
            " %d %04x" % item for item in txn.towers)))


def write_fast_control(scenario, handle):
    fast = scenario.fast_control
    l1a = fast.l1a
    handle.write("first %d\nlock %d\nend %d\n" % (fast.first, fast.lock,
                                                     scenario.stimulus.cycles))
    for length in fast.orbits:
        handle.write("orbit %d\n" % length)
    for crossing, flag in sorted(fast.bc0.items()):
        handle.write("bc0 %d %d\n" % (crossing, flag))
    for item in fast.extra:
        handle.write("extra %d %d %d %d %d\n" % item)
    for item in fast.drop:
        handle.write("drop %d %d\n" % item)
    last = l1a["last"] if l1a["last"] is not None else -1
    handle.write("l1a %d %d %d %d %d %d %d\n" % (
        int(l1a["mode"] == "poisson"), l1a["rate_khz"], l1a["seed"], int(l1a["obey_throttle"]),
        l1a["delay"], l1a["first"], last))
    for crossing in sorted(l1a["crossings"]):
        handle.write("l1a_at %d\n" % crossing)
    for crossing in fast.resync:
        handle.write("resync %d\n" % crossing)


def write_files(scenario, model, folder):
    stim = scenario.stimulus
    os.makedirs(folder, exist_ok=True)

    with open(os.path.join(folder, "packets.txt"), "w") as handle:
        write_packets(scenario, handle)

    with open(os.path.join(folder, "fc.txt"), "w") as handle:
        write_fast_control(scenario, handle)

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
        ready = scenario.rdo_ready
        handle.write("rdo_mode %d\n" % RDO_READY_MODES[ready["mode"]])
        handle.write("rdo_seed %d\n" % ready["seed"])
        handle.write("rdo_duty %d\n" % round(1000 * ready["duty"]))
        for name in ("stall_max", "stall_every"):
            if name in ready:
                handle.write("rdo_%s %d\n" % (name, ready[name]))
        if "drain" in ready:
            handle.write("rdo_drain_cycle %d\n" % (scenario.lock_cycle + 9 * ready["drain"]))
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
