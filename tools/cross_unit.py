#!/usr/bin/env python3
"""List the paths of the synthesis endpoint report that cross from one unit instance into another."""

import argparse
import collections
import re
import sys

ENDPOINT = re.compile(r"^(?:(max|min) )?Endpoint (\S+), slack (\S+), from (\S+)")
SLICE_UNIT = re.compile(r"^(g_lane\[[0-9]+\]\.u_slice\.[A-Za-z0-9_]+)\.")
LANE_UNIT = re.compile(r"^(g_lane\[[0-9]+\]\.[A-Za-z0-9_]+)\.")
TOP_UNIT = re.compile(r"^([A-Za-z0-9_]+)\.")


# same unit naming as the synthesis script
def unit_of(name):
    match = SLICE_UNIT.match(name) or LANE_UNIT.match(name) or TOP_UNIT.match(name)
    if match:
        return match.group(1)
    if "/" in name:
        return "mcs_top"
    return "port"


def family_of(name):
    name = re.sub(r"/[^/]*$", "", name)
    name = re.sub(r"\$_.*$", "", name)
    return re.sub(r"\[[0-9]+\]", "", name)


def kind_of(unit):
    return re.sub(r"^g_lane\[[0-9]+\]\.", "g_lane[*].", unit)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("report", help="endpoint report (timing_ends.rpt, or the routed design's ends file)")
    parser.add_argument("--delay", choices=("max", "min"), default="max",
                        help="paths of this check where the report holds both")
    parser.add_argument("--paths", help="write every crossing path to this file")
    parser.add_argument("--families", type=int, default=40, help="path families to print")
    parser.add_argument("--check", action="store_true", help="exit 1 when a crossing endpoint fails")
    args = parser.parse_args()

    crossings = []
    endpoints = 0
    async_pins = 0
    with open(args.report) as handle:
        for line in handle:
            match = ENDPOINT.match(line)
            if not match:
                continue
            if (match.group(1) or "max") != args.delay:
                continue
            endpoints += 1
            end, slack, start = (match.group(2).replace("\\", ""), float(match.group(3)),
                                 match.group(4).replace("\\", ""))
            if re.search(r"/(SETN|RESETN)$", end):
                async_pins += 1
                continue
            start_unit, end_unit = unit_of(start), unit_of(end)
            if "port" in (start_unit, end_unit) or start_unit == end_unit:
                continue
            crossings.append((slack, start_unit, end_unit, start, end))

    if endpoints == 0:
        sys.exit(f"{args.report}: no endpoint lines")
    crossings.sort()

    print(f"endpoints {endpoints}, asynchronous pins left out {async_pins}")
    print(f"endpoints whose worst path crosses units {len(crossings)}, "
          f"failing {sum(1 for row in crossings if row[0] < 0)}")
    print()

    # unit pairs, lanes merged
    pairs = collections.OrderedDict()
    for slack, start_unit, end_unit, _, _ in crossings:
        key = (kind_of(start_unit), kind_of(end_unit))
        count, failing, worst = pairs.get(key, (0, 0, slack))
        pairs[key] = (count + 1, failing + (slack < 0), min(worst, slack))
    print(f"{'worst':>10} {'paths':>7} {'failing':>7}  start unit -> end unit")
    for (start_kind, end_kind), (count, failing, worst) in pairs.items():
        print(f"{worst:10.1f} {count:7d} {failing:7d}  {start_kind} -> {end_kind}")
    print()

    # families, indexes dropped
    families = collections.OrderedDict()
    for slack, _, _, start, end in crossings:
        key = (family_of(start), family_of(end))
        if key not in families:
            families[key] = [slack, 0, start, end]
        families[key][1] += 1
    print(f"{'worst':>10} {'paths':>7}  startpoint -> endpoint (worst of the family)")
    for slack, count, start, end in list(families.values())[:args.families]:
        print(f"{slack:10.1f} {count:7d}  {start} -> {end}")
    if len(families) > args.families:
        print(f"... {len(families) - args.families} more families")

    if args.paths:
        with open(args.paths, "w") as out:
            out.write(f"{'slack':>10}  {'start unit':<28} {'end unit':<28}  startpoint -> endpoint\n")
            for slack, start_unit, end_unit, start, end in crossings:
                out.write(f"{slack:10.1f}  {start_unit:<28} {end_unit:<28}  {start} -> {end}\n")

    failing = sum(1 for row in crossings if row[0] < 0)
    if args.check and failing:
        sys.exit(f"{failing} endpoints between units fail")


if __name__ == "__main__":
    main()
