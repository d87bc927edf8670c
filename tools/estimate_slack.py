#!/usr/bin/env python3
"""Print the worst slack of the synthesis layout estimate and fail when it is negative."""

import re
import sys

PATH = re.compile(r"^Path from (\S+) to (\S+): starts at \S+, arrives at (\S+), is needed at (\S+), slack (\S+)$")
MODULE = re.compile(r"^Module (\S+): period (\S+),")


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: estimate_slack.py estimate.rpt")
    paths = []
    modules = 0
    with open(sys.argv[1]) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if MODULE.match(line):
                modules += 1
            match = PATH.match(line)
            if match:
                paths.append((float(match.group(5)), match.group(1), match.group(2)))
            elif line.startswith("Path from"):
                sys.exit(f"{sys.argv[1]}: unparsed path line: {line}")
    if modules == 0 or not paths:
        sys.exit(f"{sys.argv[1]}: no module or path lines")
    slack, start, end = min(paths)
    print(f"layout estimate: worst slack {slack:.1f} ps over {len(paths)} listed paths")
    print(f"  {start} -> {end}")
    if slack < 0:
        sys.exit("layout estimate misses the clock")


if __name__ == "__main__":
    main()
