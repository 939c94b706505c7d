#!/usr/bin/env python3
"""Drops the clock insertion delay (min_clock_tree_path and max_clock_tree_path groups) from a
unit model written by write_timing_model. Before placement the unit's clock net has no buffer
tree, so that delay is the unbuffered net's, and the top would apply it to every path in and out
of the unit although the model's arcs are taken at the clock pin with an ideal clock. The top
gives every unit the same ideal insertion delay as the unit runs."""
import re
import sys


def strip(text):
    out = []
    pos = 0
    removed = 0
    for match in re.finditer(r"\n([ \t]*)timing\(\) \{", text):
        if match.start() < pos:
            continue
        depth = 0
        end = match.end() - 1
        while True:
            char = text[end]
            depth += char == "{"
            depth -= char == "}"
            end += 1
            if depth == 0:
                break
        group = text[match.start():end]
        if re.search(r"timing_type : (min|max)_clock_tree_path;", group):
            out.append(text[pos:match.start()])
            pos = end
            removed += 1
    out.append(text[pos:])
    return "".join(out), removed


def main(source, target):
    with open(source) as handle:
        text, removed = strip(handle.read())
    clocks = len(re.findall(r"clock : true;", text))
    if clocks == 0 or removed != 2 * clocks:
        print(f"FAIL model_clock: {source} has {removed} clock tree path groups for {clocks} clocks")
        return 1
    with open(target, "w") as handle:
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main(*sys.argv[1:]))
