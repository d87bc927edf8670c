#!/usr/bin/env python3
"""Draws mutant lines across the RTL units and appends them to the mutant table."""
import argparse
import os
import random
import re
import subprocess
import sys
import tempfile

UNITS = {
    "front": "rtl/front",
    "err": "rtl/err",
    "rd_dma": "rtl/rd_dma",
    "wr_dma": "rtl/wr_dma",
    "scan": "rtl/scan",
    "lane": "rtl/lane",
    "pred": "rtl/pred",
    "commit": "rtl/commit",
}

# fixed operator list, tried in this order
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("<=", "<"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + 1'b1", " - 1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|credit|full|empty|head|tail|pending|busy|done|"
    r"abort|flush|start|last|first|grant|pop|push|level|idle|stall|error")


def mutable(text):
    stripped = text.strip()
    if not stripped or stripped.startswith("//"):
        return False
    if re.match(r"^(module|endmodule|import|input|output|parameter|localparam|typedef|"
                r"logic|end|begin|assert|`|\)|\(|function|endfunction|case|endcase|"
                r"default|always|else\s*begin$|for\s*\(|genvar)", stripped):
        return False
    if "assert property" in stripped or "|->" in stripped or "|=>" in stripped:
        return False
    return any(old in text for old, _ in OPERATORS)


def mutate(text):
    code = text.split("//")[0]
    for old, new in OPERATORS:
        index = code.find(old)
        if index >= 0:
            if old == "!" and code[index:index + 2] == "!=":
                continue
            return old, new, text[:index] + new + text[index + len(old):]
    return None


def candidates(root):
    lines = []
    for unit, folder in UNITS.items():
        path = os.path.join(root, folder)
        if not os.path.isdir(path):
            continue
        for name in sorted(os.listdir(path)):
            if not name.endswith(".sv"):
                continue
            file_path = os.path.join(folder, name)
            in_assertions = False
            with open(os.path.join(root, file_path)) as handle:
                for number, text in enumerate(handle, start=1):
                    if "assert property" in text or "cover property" in text:
                        in_assertions = True
                    if in_assertions and text.strip().endswith(";"):
                        in_assertions = False
                        continue
                    if in_assertions:
                        continue
                    if mutable(text):
                        kind = "control" if CONTROL_WORDS.search(text) else "data"
                        lines.append((unit, file_path, number, kind, text.rstrip("\n")))
    return lines


def shuffled(items, seed):
    # shuf reads its randomness from a byte stream made from a fixed seed
    generator = random.Random(seed)
    with tempfile.NamedTemporaryFile() as source:
        source.write(bytes(generator.getrandbits(8) for _ in range(1 << 16)))
        source.flush()
        data = "\n".join(str(index) for index in range(len(items))) + "\n"
        order = subprocess.run(["shuf", "--random-source=" + source.name],
                               input=data, capture_output=True, text=True, check=True).stdout
    return [items[int(index)] for index in order.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", default=",".join(UNITS))
    args = parser.parse_args()

    existing = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle][1:]
    taken = {(row[2], row[3]) for row in existing}
    wanted_units = args.units.split(",")
    pool = [line for line in candidates(args.root)
            if line[0] in wanted_units and (line[1], str(line[2])) not in taken]
    pool = shuffled(pool, args.seed)

    need = args.count
    control_need = need // 2
    chosen = []
    control = [line for line in pool if line[3] == "control"]
    data = [line for line in pool if line[3] == "data"]
    # spread across units: take round-robin by unit within each class
    for group, quota in ((control, control_need), (data, need - control_need)):
        by_unit = {}
        for line in group:
            by_unit.setdefault(line[0], []).append(line)
        while quota > 0 and any(by_unit.values()):
            for unit in wanted_units:
                if quota == 0:
                    break
                if by_unit.get(unit):
                    chosen.append(by_unit[unit].pop(0))
                    quota -= 1

    next_id = len(existing) + 1
    rows = []
    for unit, file_path, number, kind, text in chosen:
        old, new, mutated = mutate(text)
        rows.append([f"M{next_id:02d}", unit, file_path, str(number), kind,
                     text.strip(), mutated.strip(), f"unit:{unit}"])
        next_id += 1

    header = ["id", "unit", "file", "line", "class", "old", "new", "test"]
    with open(args.table, "w") as handle:
        handle.write("\t".join(header) + "\n")
        for row in existing + rows:
            handle.write("\t".join(row) + "\n")
    print(f"{len(rows)} rows added, {len(existing) + len(rows)} in the table")


if __name__ == "__main__":
    sys.exit(main())
