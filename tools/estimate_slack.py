#!/usr/bin/env python3
"""Print the worst slack of the synthesis layout estimate and fail when it is negative."""

import re
import sys

PATH = re.compile(r"^Path from (\S+) to (\S+): starts at \S+, arrives at (\S+), is needed at (\S+), slack (\S+)$")
MODULE = re.compile(r"^Module (\S+): period (\S+),")
NOTE = re.compile(r"\[FLOW-040\] .*?; the clock of (\S+) ps is (met with|missed by) (\S+) ps")


def listed_paths(name):
    paths = []
    modules = 0
    with open(name) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if MODULE.match(line):
                modules += 1
            match = PATH.match(line)
            if match:
                paths.append((float(match.group(5)), match.group(1), match.group(2)))
            elif line.startswith("Path from"):
                sys.exit(f"{name}: unparsed path line: {line}")
    if modules == 0 or not paths:
        sys.exit(f"{name}: no module or path lines")
    return paths


# the closing note times the whole design with the estimate's wires, and can be
# worse than every path that the report lists
def whole_design(name):
    notes = []
    with open(name) as handle:
        for line in handle:
            if "[FLOW-040]" not in line:
                continue
            match = NOTE.search(line)
            if not match:
                sys.exit(f"{name}: unparsed closing note: {line.strip()}")
            slack = float(match.group(3).replace(",", ""))
            notes.append(slack if match.group(2) == "met with" else -slack)
    if len(notes) != 1:
        sys.exit(f"{name}: {len(notes)} closing notes, expected one")
    return notes[0]


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: estimate_slack.py estimate.rpt synth.log")
    paths = listed_paths(sys.argv[1])
    slack, start, end = min(paths)
    print(f"layout estimate: worst slack {slack:.1f} ps over {len(paths)} listed paths")
    print(f"  {start} -> {end}")
    whole = whole_design(sys.argv[2])
    print(f"whole design by the estimate: {whole:.1f} ps")
    if min(slack, whole) < 0:
        sys.exit("layout estimate misses the clock")


if __name__ == "__main__":
    main()
