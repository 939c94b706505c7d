"""Writes a top-level case with the model, plus the testbench's own checks and event counts."""
import argparse
import json
import os
import pickle
import random
import sys

from abd_model import chip, frontend, run, stimulus
from abd_model.config import ADDR_CHIP_STAT

# CHIP_STAT[7], read at the end of every run. The model never counts a late frame.
LATE_FRAMES = ADDR_CHIP_STAT + 4 * 7


def cycle_of(item, lock_cycle):
    if "cycle" in item:
        return item["cycle"]
    return lock_cycle + 9 * item["crossing"] + item.get("offset", 0)


def read_plan(path):
    """Skews, lane faults, event kinds and lane states that a directed test lists."""
    plan = {"skew": {}, "faults": [], "events": {}, "expect": [], "stats": [], "windows": []}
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
            elif fields[0] == "event":
                plan["events"][int(fields[1])] = {"kind": fields[2], "seed": int(fields[3])}
            elif fields[0] == "expect":
                plan["expect"].append((int(fields[1]), int(fields[2]), fields[3],
                                       int(fields[4])))
            elif fields[0] == "window":
                plan["windows"].append((int(fields[1]), int(fields[2]), fields[3]))
            elif fields[0] == "stat":
                plan["stats"].append({"crossing": int(fields[1]), "op": "stat",
                                      "addr": fields[2]})
            elif fields[0] == "lstat":
                plan["stats"].append({"crossing": int(fields[1]), "offset": int(fields[2]),
                                      "op": "ls", "addr": fields[3]})
    return plan


def place_events(case, chosen):
    """Puts a directed test's own events into their slots of the case.

    A repeated list is unrolled over every slot the run can hold (P is at least 6), so the other
    slots keep the events that they carry in the other directed tests.
    """
    if not chosen:
        return
    specs = case.get("events", [])
    if case.get("repeat") and specs:
        slots = case.get("crossings", 200) // 6 + 16
        specs = [specs[index % len(specs)] for index in range(slots)]
    specs = specs + [{"kind": "empty"}] * (max(chosen) + 1 - len(specs))
    for index, spec in chosen.items():
        specs[index] = spec
    case["events"] = specs


def check_lanes(model, expectations):
    """Confirms from the model that each listed lane state holds, and prints it.

    A lane is declared misaligned (vote) on the word of its fourth disagreement and leaves after
    it; an empty read (empty) takes it out on the word read.
    """
    failures = 0
    for index, lane, state, word in expectations:
        if index >= len(model.events) or model.events[index].result is None:
            print("FAIL plan: event %d is not in the model run" % index)
            failures += 1
            continue
        result = model.events[index].result
        status = result.lanes[lane]
        usable = bool(result.usable0 >> lane & 1)
        declared = status.disagreements >= frontend.DISAGREE_LIMIT
        if status.lost_at is None:
            seen = "usable" if usable else "hunting"
            at = 0
        elif declared:
            seen, at = "vote", status.lost_at - 1
        elif status.header_error:
            seen, at = "header", 0
        else:
            seen, at = "empty", status.lost_at
        print("event %d lane %d: %s on word %d (lost_at %s, %d disagreements, usable at word 0 %d)"
              % (index, lane, seen, at, status.lost_at, status.disagreements, usable))
        if (seen, at) != (state, word):
            print("FAIL plan: event %d lane %d expected %s on word %d" % (index, lane, state, word))
            failures += 1
    return failures


def check_two_headers(model, stimulus, index, lane, window):
    """Confirms that the four cycles before the lane's empty read bring two BC0 headers, the first
    before its judged read and the second from it on, and that the model's lane takes the second
    at a bunch-0 word 0 read between the empty read and the vote."""
    loss = window.empty_read
    arrivals = stimulus.lanes[lane]
    held = [cycle for cycle in range(loss - 4, loss)
            if cycle in arrivals and chip.is_bc0_header(arrivals[cycle])]
    following = model.events[index + 1] if index + 1 < len(model.events) else None
    word0 = None
    taken = None
    if following is not None and following.bunch == 0 and following.result is not None:
        word0 = following.start
        words = following.result.lanes[lane].words
        taken = words[0] if words else None
    print("event %d lane %d: BC0 headers arrived on cycles %s of %d to %d, bunch-0 word 0 read on "
          "cycle %s takes %s" % (index, lane, " ".join(str(cycle) for cycle in held) or "none",
                                 loss - 4, loss - 1, word0,
                                 "none" if taken is None else "%016x" % taken))
    if not (len(held) == 2 and held[0] < window.judged <= held[1] and word0 is not None
            and loss < word0 < window.known and taken == arrivals[held[1]]):
        print("FAIL plan: event %d lane %d expected two BC0 headers around its judged read and "
              "a bunch-0 word 0 read of the second before the vote" % (index, lane))
        return 1
    return 0


def check_windows(model, expectations, stimulus):
    """Confirms that a lane voted out reads an empty FIFO, and receives a BC0 header, after its
    judged read and before the vote is known.

    The order is header_first when the header arrives before the empty read and loss_first when
    it arrives after it. two_headers is header_first with a second BC0 header that arrived before
    the judged read, checked by check_two_headers.
    """
    failures = 0
    for index, lane, order in expectations:
        seq = model.events[index].seq if index < len(model.events) else None
        windows = [window for window in model.vote_windows
                   if window.seq == seq and window.lane == lane]
        if not windows:
            print("FAIL plan: event %d lane %d is not voted out" % (index, lane))
            failures += 1
            continue
        window = windows[0]
        print("event %d lane %d: judged read on cycle %d, vote known on cycle %d, own empty read "
              "on cycle %s, BC0 header arrivals on cycles %s"
              % (index, lane, window.judged, window.known, window.empty_read,
                 " ".join(str(cycle) for cycle in window.headers) or "none"))
        loss = window.empty_read
        if loss is None or not window.judged < loss < window.known:
            print("FAIL plan: event %d lane %d expected its own empty read between the judged "
                  "read and the vote" % (index, lane))
            failures += 1
            continue
        headers = [cycle for cycle in window.headers if cycle < window.known]
        inside = [cycle for cycle in headers
                  if (cycle < loss if order in ("header_first", "two_headers") else cycle > loss)]
        if not inside:
            print("FAIL plan: event %d lane %d expected a BC0 header %s its empty read and "
                  "before the vote" % (index, lane,
                                       "after" if order == "loss_first" else "before"))
            failures += 1
        elif order == "two_headers":
            failures += check_two_headers(model, stimulus, index, lane, window)
    return failures


def reseed(value, seed):
    """The generator seed that a case's own seed value takes under the run's SEED, so that SEED 1
    keeps every case exactly as written."""
    if seed == 1:
        return value
    return random.Random("%d %d" % (seed, value)).randrange(1, 1 << 31)


def apply_seed(case, seed):
    """Draws the events, lane skews, Poisson L1As and readout backpressure of the case from new
    generators under SEED, and lets an event that does not fit its packets be drawn again.
    Explicit skews, listed L1As and every other key are kept."""
    if seed == 1:
        return
    for spec in case.get("events", []):
        if spec.get("kind") != "empty":
            spec["seed"] = reseed(spec.get("seed", 1), seed)
    if "skew" not in case:
        case["skew_seed"] = reseed(case.get("skew_seed", 7), seed)
    l1a = case.get("l1a")
    if l1a is not None and l1a.get("mode") == "poisson":
        l1a["seed"] = reseed(l1a.get("seed", 1), seed)
    ready = case.setdefault("rdo_ready", {})
    ready["seed"] = reseed(ready.get("seed", 1), seed)
    case["fit_redraws"] = 20


def check_time_mode(case, model, cycles):
    """Fails a case whose change of time mode reaches no event with a complete frame in the run,
    because its time-mode events would be lost without a mismatch."""
    failures = 0
    for change in case.get("changes", []):
        if "time_mode" not in change["config"]:
            continue
        value = change["config"]["time_mode"]
        taken = [event for event in model.events
                 if event.crossing >= change["crossing"] and event.cfg.time_mode == value
                 and event.clusters is not None and event.frame_end < cycles]
        print("time mode %d written at crossing %d: %d events with a frame in the run"
              % (value, change["crossing"], len(taken)))
        if not taken:
            print("FAIL case: time mode %d written at crossing %d takes effect on no event "
                  "with a frame in the run" % (value, change["crossing"]))
            failures += 1
    return failures


def shared_cells(clusters):
    """Cells of an event that are members of two clusters."""
    return sum(1 for cell_parts in clusters.parts if len(cell_parts) == 2)


def split_settings(case):
    """Split modes that the case's configuration and changes set."""
    modes = {case.get("config", {}).get("split_mode", 0)}
    modes |= {change["config"]["split_mode"] for change in case.get("changes", [])
              if "split_mode" in change["config"]}
    return modes


def settings_hold(cfg, settings):
    """Whether a configuration holds the settings of a case change."""
    expected = cfg.copy()
    expected.update(settings)
    return expected == cfg


def check_split_mode(case, model, cycles):
    """Fails a case whose change of split mode or attenuation reaches no event with a complete
    frame in the run, and a split case whose events with a frame share no cell, because either
    would pass without testing the split mode."""
    failures = 0
    for change in case.get("changes", []):
        settings = {name: value for name, value in change["config"].items()
                    if name in ("split_mode", "split_atten")}
        if not settings:
            continue
        taken = [event for event in model.events
                 if event.crossing >= change["crossing"] and event.clusters is not None
                 and event.frame_end < cycles and settings_hold(event.cfg, settings)]
        print("split setting %s written at crossing %d: %d events with a frame in the run"
              % (json.dumps(settings, sort_keys=True), change["crossing"], len(taken)))
        if not taken:
            print("FAIL case: the split setting written at crossing %d takes effect on no event "
                  "with a frame in the run" % change["crossing"])
            failures += 1
    if 1 not in split_settings(case):
        return failures

    # Shared cells per event and records that carry a shared count in the expected frames
    framed = [event for event in model.events
              if event.clusters is not None and event.frame_end < cycles]
    split_events = [event for event in framed if event.cfg.split_mode]
    shared = [shared_cells(event.clusters) for event in split_events]
    records = 0
    split_frame = False
    for _, value, sof in model.out:
        if sof:
            split_frame = bool(value >> 49 & 1)
        elif split_frame and value >> 63 & 1 and value >> 48 & 0x7F:
            records += 1
    print("split mode: %d of %d events with a frame, %d with shared cells, %d shared cells, "
          "largest %d in one event, %d sent records with a shared count"
          % (len(split_events), len(framed), sum(1 for count in shared if count),
             sum(shared), max(shared, default=0), records))
    clear = [event for event in framed if not event.cfg.split_mode
             and shared_cells(event.clusters)]
    if clear:
        print("FAIL model: %d events with split mode clear share cells" % len(clear))
        failures += 1
    if not sum(shared):
        print("FAIL case: split mode is set but no event with a frame in the run shares a cell")
        failures += 1
    return failures


def usable_throughout(result, lane):
    return bool(result.usable0 >> lane & 1) and result.lanes[lane].lost_at is None


def check_intact_lanes(case, model, cycles):
    """Fails a case with intact_lanes set when a lane drops a record, or a lane that no fault
    names is not usable for a whole event, in any event with a frame in the run."""
    faulted = {fault["lane"] for fault in case.get("faults", [])}
    events = [event for event in model.events
              if event.result is not None and event.frame_end < cycles]
    failures = 0
    lost = 0
    for event in events:
        result = event.result
        for lane, state in enumerate(result.lanes):
            if not event.cfg.lane_mask >> lane & 1:
                continue
            whole = usable_throughout(result, lane)
            lost += lane in faulted and not whole
            if state.dropped or lane not in faulted and not whole:
                print("FAIL case: event %d (bunch %d, orbit %d) lane %d drops %d records, "
                      "disagrees on %d cycles, usable at word 0 %d, lost at word %s"
                      % (event.seq, event.bunch, event.orbit, lane, state.dropped,
                         state.disagreements, result.usable0 >> lane & 1, state.lost_at))
                failures += 1
    print("intact lanes: %d events with a frame, %d cells accepted, %d event lanes lost to the "
          "faults on lanes %s" % (len(events), sum(len(event.result.cells) for event in events),
                                  lost, " ".join(str(lane) for lane in sorted(faulted))))
    return failures


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the files of one top-level case")
    parser.add_argument("case")
    parser.add_argument("folder")
    parser.add_argument("--plan", help="skews and faults listed by a directed test")
    parser.add_argument("--seed", type=int, default=1, help="SEED of the run, 1 for the case as written")
    args = parser.parse_args(argv)

    with open(args.case) as handle:
        case = json.load(handle)
    if os.environ.get("TOP_LATENCY"):
        case.setdefault("config", {})["latency"] = int(os.environ["TOP_LATENCY"])
    if os.environ.get("TOP_CROSSINGS"):
        case["crossings"] = min(case.get("crossings", 200), int(os.environ["TOP_CROSSINGS"]))
    plan = read_plan(args.plan) if args.plan else None
    if plan:
        place_events(case, plan["events"])
    apply_seed(case, args.seed)
    scenario = stimulus.build(case, plan)
    lock = scenario.lock_cycle
    for spec, taken in scenario.redraws:
        print("event %s does not fit its packets, drawn again from seed %d"
              % (json.dumps(spec, sort_keys=True), taken))

    # Core resets are not part of the model's case keys yet, so they are added here
    for item in case.get("resets", []):
        first = cycle_of(item, lock)
        scenario.stimulus.resets.append((first, first + item["cycles"] - 1))

    # A statistic read takes its expected value from the model on the read's first cycle. It
    # must be placed where the counter is steady, because the core samples it some cycles later.
    if plan:
        case["checks"] = case.get("checks", []) + plan["stats"]
    case["checks"] = case.get("checks", []) + [
        {"op": "stat", "addr": "0x%04x" % LATE_FRAMES, "cycle": scenario.stimulus.cycles - 128}]
    for item in case.get("checks", []):
        if item["op"] == "stat":
            scenario.stimulus.probes.append((cycle_of(item, lock), int(str(item["addr"]), 0)))

    model = chip.run(scenario.stimulus)
    reads = {(cycle, addr): value for cycle, addr, value in model.stat_reads}
    for item in case.get("checks", []):
        if item["op"] == "stat":
            value = reads[(cycle_of(item, lock), int(str(item["addr"]), 0))]
            item.update(op="r", data=value, mask=0xFFFFFFFF)
            print("statistic 0x%04x at crossing %s: %d" % (int(str(item["addr"]), 0),
                                                         item.get("crossing"), value))
    if plan and (check_lanes(model, plan["expect"])
                 + check_windows(model, plan["windows"], scenario.stimulus)):
        return 1
    if check_time_mode(case, model, scenario.stimulus.cycles):
        return 1
    if check_split_mode(case, model, scenario.stimulus.cycles):
        return 1
    if case.get("intact_lanes") and check_intact_lanes(case, model, scenario.stimulus.cycles):
        return 1
    run.write_files(scenario, model, args.folder)

    # A busy reset is checked by the testbench on its first cycle
    with open(os.path.join(args.folder, "case.txt"), "a") as handle:
        for item in case.get("resets", []):
            if item.get("busy"):
                handle.write("reset_busy %d\n" % cycle_of(item, lock))
        if "pclk_ps" in case:
            handle.write("pclk_ps %d\n" % case["pclk_ps"])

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
        for item in sorted(case.get("checks", []), key=lambda item: cycle_of(item, lock)):
            handle.write("%d %s %04x %08x %08x\n" % (
                cycle_of(item, lock), item["op"], int(str(item.get("addr", 0)), 0),
                int(str(item.get("data", 0)), 0), int(str(item.get("mask", "0xffffffff")), 0)))

    with open(os.path.join(args.folder, "events.txt"), "w") as handle:
        for event in model.events:
            if event.clusters is None:
                continue
            ids = event.clusters.ids
            handle.write("%d %d %d %d %d %d\n" % (
                event.seq, event.frame, len(ids), sum(1 for index in ids if index >= 0),
                sum(total.count for total in event.clusters.sums),
                shared_cells(event.clusters)))

    print("%s: %d cycles, %d frames, %d output words, lock at cycle %d" % (
        os.path.basename(args.case), scenario.stimulus.cycles, len(model.events),
        len(model.out), lock))
    return 0


if __name__ == "__main__":
    sys.exit(main())
