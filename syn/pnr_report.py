#!/usr/bin/env python3
"""One row per layout run of make pnr: size, cells, macros, area, worst setup and hold slack at
WC and BC, router DRC violations and unrouted nets. A missing report or figure fails the run."""
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIGURES = ["design", "cells", "macros", "area", "unrouted"] + \
    [f"{check}_{corner}" for corner in CORNERS for check in ("setup", "hold")]


def drc_count(work):
    """Violations left by the detailed router, from the last count in its log."""
    logs = list(work.glob("logs/asap7/*/base/5_2_route.log"))
    if not logs:
        raise ValueError("no detailed route log")
    counts = re.findall(r"Number of violations = (\d+)", logs[0].read_text())
    if not counts:
        raise ValueError("no violation count in the detailed route log")
    return int(counts[-1])


def read_run(work):
    status = (work / "flow.status").read_text().split() if (work / "flow.status").exists() else []
    if len(status) != 2:
        raise ValueError("no flow.status, the run did not end")
    if status[1] != "0":
        raise ValueError(f"flow exited with status {status[1]} after {status[0]} s")
    report = work / "corners.rpt"
    if not report.exists():
        raise ValueError("no corners.rpt")
    figures = dict(line.split(None, 1) for line in report.read_text().splitlines() if line.strip())
    missing = [name for name in FIGURES if name not in figures or figures[name].strip() == "none"]
    if missing:
        raise ValueError("corners.rpt lacks " + ", ".join(missing))
    figures = {name: figures[name].strip() for name in FIGURES}
    figures["drc"] = str(drc_count(work))
    figures["runtime"] = status[0]
    figures["params"] = (work / "params").read_text().strip() or "full size"
    return figures


def main(runs):
    if not runs:
        print("FAIL pnr-report: no runs in build/pnr")
        return 1
    header = ["unit", "size", "cells", "macros", "area um2", "setup WC", "hold WC", "setup BC",
              "hold BC", "DRC", "unrouted", "runtime s", "result"]
    print(" | ".join(header))
    failed = 0
    for work in map(Path, sorted(runs)):
        try:
            f = read_run(work)
        except (OSError, ValueError) as error:
            print(f"{work.name} | FAIL: {error}")
            failed += 1
            continue
        met = (int(f["drc"]) == 0 and int(f["unrouted"]) == 0 and
               all(float(f[f"{check}_{corner}"]) >= 0 for corner in CORNERS
                   for check in ("setup", "hold")))
        failed += not met
        print(" | ".join([work.name, f["params"], f["cells"], f["macros"], f["area"],
                          f["setup_WC"], f["hold_WC"], f["setup_BC"], f["hold_BC"], f["drc"],
                          f["unrouted"], f["runtime"], "met" if met else "FAIL"]))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
