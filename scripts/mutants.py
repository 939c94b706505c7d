#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs) listed in dv/mutants/mutants.tsv."""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "waiver"]
PROOF_TIMEOUT = 1800

# Fault operators, tried in this order on a drawn line; the first that applies is used
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"<=", "<"),
    (r"(?<![<=])<(?![<=])", "<="),
    (r">=", ">"),
    (r"(?<![>=-])>(?![>=])", ">="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"(?<![&])&(?![&])", "|"),
    (r"(?<![|])\|(?![|])", "&"),
    (r"\^", "&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"(?<![+:])\+(?![+:])", "-"),
    (r">>", "<<"),
]

# The part of a line that a fault may change: the condition of an if, else the right-hand side
REGION = re.compile(r"^(?P<head>.*?\bif\s*)(?P<body>\(.*\))(?P<tail>.*)$|"
                    r"^(?P<lhs>[^=<>!]*?(?:<=|(?<![=!<>])=(?!=)))(?P<rhs>.*)$")

# Units tested together with another unit's testbench
TEST_OF_UNIT = {"sed": "hst"}

CONTROL_WORDS = {"if", "case", "valid", "ready", "state", "count", "first", "last", "end", "start",
                 "done", "pending", "busy", "enable", "full", "empty", "pointer", "lock", "epoch",
                 "phase", "flag", "hit"}


def is_control(text):
    """A line is control logic when a name part (split at underscores) is a control word."""
    parts = re.findall(r"[A-Za-z]+", text.split("//")[0].replace("_", " "))
    return any(part.lower() in CONTROL_WORDS for part in parts)


def logic_lines(path):
    """Lines of RTL logic: assignments and conditions outside comments and declarations."""
    lines = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            code = text.split("//")[0].strip()
            if not code or code.startswith(("input", "output", "wire", "reg", "localparam",
                                            "parameter", "module", "`", "genvar", "integer",
                                            "function", "end", "begin", "endmodule", ".")):
                continue
            if "=" not in code and not code.startswith(("if", "else if", "case")):
                continue
            lines.append((number, text.rstrip("\n")))
    return lines


def mutate(text):
    code, _, comment = text.partition("//")
    if re.search(r"\bfor\s*\(", code):
        return None
    match = REGION.match(code)
    if not match:
        return None
    if match.group("body") is not None:
        head, body, tail = match.group("head"), match.group("body"), match.group("tail")
    else:
        head, body, tail = match.group("lhs"), match.group("rhs"), ""
    for pattern, replacement in OPERATORS:
        if re.search(pattern, body):
            mutated = re.sub(pattern, replacement, body, count=1)
            if mutated != body:
                return head + mutated + tail + ("//" + comment if comment else "")
    return None


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        rows = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(rows, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is a one-line fault applied to a copy of the "
                     "RTL, never to the product.\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def changed_lines(path, base):
    """Line numbers of path that differ from revision base (added or changed)."""
    diff = subprocess.run(["git", "diff", "-U0", base, "--", path], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout
    lines = set()
    for start, length in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        count = 1 if length == "" else int(length)
        lines.update(range(int(start), int(start) + count))
    return lines


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    candidates = {"control": [], "data": []}
    for unit in args.units:
        folder = os.path.join("rtl", unit)
        for name in sorted(os.listdir(os.path.join(ROOT, folder))):
            if not name.endswith(".v"):
                continue
            path = os.path.join(folder, name)
            changed = changed_lines(path, args.since) if args.since else None
            for number, text in logic_lines(os.path.join(ROOT, path)):
                if (path, str(number)) in taken or mutate(text) is None:
                    continue
                if changed is not None and number not in changed:
                    continue
                kind = "control" if is_control(text) else "data"
                candidates[kind].append(f"{unit}\t{path}\t{number}")
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    control = args.count // 2 if args.control is None else args.control
    for kind in ("control", "data"):
        count = control if kind == "control" else args.count - control
        shuf = subprocess.run(f"shuf -n {count} --random-source=<(yes {args.seed})", shell=True,
                              executable="/bin/bash", input="\n".join(candidates[kind]) + "\n",
                              capture_output=True, text=True, check=True)
        for entry in shuf.stdout.split("\n"):
            if not entry:
                continue
            unit, path, number = entry.split("\t")
            with open(os.path.join(ROOT, path)) as handle:
                text = handle.read().split("\n")[int(number) - 1]
            rows.append({"id": str(next_id), "unit": unit, "file": path, "line": number,
                         "class": kind, "old": text.strip(), "new": mutate(text).strip(),
                         "test": f"test-{TEST_OF_UNIT.get(unit, unit)}", "waiver": ""})
            next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {os.path.relpath(TABLE, ROOT)}")


def apply_fault(row, folder):
    """Apply a row's fault to the copy in folder; False when its line is gone."""
    path = os.path.join(folder, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    # The line is found by its text, so edits elsewhere in the file do not lose it
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    index = int(row["line"]) - 1
    if len(matches) == 1:
        index = matches[0]
    elif index not in matches:
        return False
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def proof_of(row):
    """The eqy file named by a waiver of the form 'proved by <file>: <reason>'."""
    match = re.match(r"proved by (\S+\.eqy):", row.get("waiver") or "")
    return match.group(1) if match else None


def prove_one(row, build):
    """Run a row's equivalence proof with the product RTL in gold/ and the faulty copy in gate/."""
    proof = proof_of(row)
    folder = os.path.join(build, f"proof{row['id']}")
    shutil.rmtree(folder, ignore_errors=True)
    for side in ("gold", "gate"):
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, side, "rtl"))
    if not apply_fault(row, os.path.join(folder, "gate")):
        return "line gone"
    name = os.path.basename(proof)
    shutil.copy(os.path.join(ROOT, proof), os.path.join(folder, name))
    # Yosys's abc can hang with a long TMPDIR
    environment = dict(os.environ, TMPDIR="/tmp")
    try:
        result = subprocess.run(["eqy", "-f", name], cwd=folder, env=environment,
                                capture_output=True, text=True, timeout=PROOF_TIMEOUT)
    except subprocess.TimeoutExpired:
        return f"proof timed out after {PROOF_TIMEOUT} s"
    log = result.stdout + result.stderr
    with open(os.path.join(folder, "proof.log"), "w") as handle:
        handle.write(log)
    if result.returncode == 0 and "DONE (PASS" in log:
        return "proved"
    return f"proof failed, see {os.path.relpath(folder, ROOT)}/proof.log"


def run_one(row, build):
    folder = os.path.join(build, f"mutant{row['id']}")
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(ROOT, folder, ignore=shutil.ignore_patterns("build", ".git"))
    if not apply_fault(row, folder):
        return row, "line gone"
    result = subprocess.run(["make", "--no-print-directory", row["test"], "JOBS=1"], cwd=folder,
                            capture_output=True, text=True)
    log = result.stdout + result.stderr
    shutil.rmtree(folder, ignore_errors=True)
    if result.returncode == 0:
        # A survivor with a proof counts only when the proof finishes and passes
        return row, prove_one(row, build) if proof_of(row) else "survived"
    if "FAIL " in log and "build of" in log:
        return row, "does not build"
    # A wall-clock time-out of the simulation is no kill; only the testbench's own checks are
    if "exit status 124," in log:
        return row, "timed out"
    return row, "killed"


def run(args):
    rows = [row for row in read_table() if row["unit"] in args.units]
    if not rows:
        print(f"no mutant rows for units {' '.join(args.units)}")
        return 1
    build = os.path.join(ROOT, "build", "mutants")
    os.makedirs(build, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, build), rows))
    killed = 0
    survived = 0
    proved = 0
    waived = 0
    for row, outcome in results:
        if outcome == "proved":
            outcome = f"survived, proved equivalent by {proof_of(row)}"
            proved += 1
        elif outcome.startswith("proof"):
            outcome = f"survived, {outcome}"
            survived += 1
        elif outcome == "survived" and row.get("waiver"):
            outcome = f"survived, waived: {row['waiver']}"
            waived += 1
        else:
            survived += outcome == "survived"
        killed += outcome == "killed"
        print(f"mutant {row['id']:>3} {row['unit']:<4} {row['file']}:{row['line']} {outcome}")
    not_run = len(results) - killed - survived - proved - waived
    print(f"mutants: {killed} killed, {proved} proved equivalent, {survived} survived, {waived} "
          f"waived as equivalent, {not_run} not run (build error, time-out or line gone)")
    print(f"{killed + proved + waived} passed, {survived + not_run} failed")
    return 0 if survived == 0 and not_run == 0 else 1


def prove(args):
    rows = [row for row in read_table() if row["id"] in args.ids]
    if not rows or any(not proof_of(row) for row in rows):
        print(f"no proof listed for every row of {' '.join(args.ids)}")
        return 1
    build = os.path.join(ROOT, "build", "mutants")
    os.makedirs(build, exist_ok=True)
    failed = 0
    for row in rows:
        outcome = prove_one(row, build)
        print(f"mutant {row['id']:>3} {row['unit']:<4} {proof_of(row)}: {outcome}")
        failed += outcome != "proved"
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--control", type=int, help="rows in control logic, half by default")
    draw_parser.add_argument("--seed", default="abingdon")
    draw_parser.add_argument("--since", help="draw only on lines added or changed since this revision")
    draw_parser.add_argument("units", nargs="+")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("units", nargs="+")
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("ids", nargs="+")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "prove": prove}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
