#!/usr/bin/env python3
"""Sums line and branch coverage of the RTL over coverage files."""
import argparse
import collections
import sys


def points(path):
    with open(path, "rb") as handle:
        for raw in handle:
            if not raw.startswith(b"C '"):
                continue
            text = raw.decode("latin-1").rstrip("\n")
            key, _, count = text[3:].rpartition("' ")
            fields = {}
            for part in key.split("\x01")[1:]:
                name, _, value = part.partition("\x02")
                fields[name] = value
            yield fields, int(count)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--report", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    waived = set()
    with open(args.waivers) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                waived.add(line.split()[0])

    hits = collections.defaultdict(int)
    for path in args.files:
        for fields, count in points(path):
            source = fields.get("f", "")
            if not source.startswith("rtl/") or source.startswith("rtl/models/"):
                continue
            kind = fields.get("t", "")
            if kind not in ("line", "branch"):
                continue
            point = (source, int(fields.get("l", 0)), fields.get("n", ""), kind,
                     fields.get("o", ""))
            hits[point] += count

    totals = {"line": [0, 0], "branch": [0, 0]}
    missed = []
    excluded = 0
    for point, count in sorted(hits.items()):
        source, line, _, kind, comment = point
        if f"{source}:{line}" in waived:
            excluded += 1
            continue
        totals[kind][1] += 1
        if count:
            totals[kind][0] += 1
        else:
            missed.append(f"{source}:{line} {kind} {comment}")

    with open(args.report, "w") as report:
        for entry in missed:
            report.write(entry + "\n")
    ok = True
    for kind, (covered, total) in totals.items():
        share = 100.0 * covered / total if total else 0.0
        print(f"{kind} coverage: {covered} of {total} points, {share:.1f}%")
        if not total or share < args.target:
            ok = False
    print(f"waived points: {excluded}, uncovered points listed in {args.report}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
