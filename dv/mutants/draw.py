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


# the test run against a mutant, by unit and file; several tests are joined by "+"
TESTS = {
    "lane": {"": "unit-lane"},
    "pred": {"mcs_div64.sv": "unit-div64", "mcs_ramp_split.sv": "unit-ramp_split",
             "mcs_cross_div.sv": "unit-ramp_split", "mcs_agg_lane.sv": "unit-agg_lane",
             "mcs_window_split.sv": "unit-window_split", "mcs_window_part.sv": "unit-window_split",
             "mcs_window_queue.sv": "unit-window_split", "mcs_result_build.sv": "unit-result_build",
             "": "unit-pred"},
    "commit": {"mcs_dispatch.sv": "unit-reorder", "mcs_reorder.sv": "unit-reorder",
               "mcs_agg.sv": "unit-agg", "mcs_bucket_ring.sv": "unit-agg",
               "mcs_bucket_table.sv": "unit-agg",
               "mcs_result_queue.sv": "unit-reorder",
               "mcs_merge.sv": "top-interval_multi_block+top-recording_gap+top-crc_mismatch",
               "mcs_pattern.sv": "unit-pattern",
               "": "top-basic_job+top-float_specials+top-random_jobs"},
    "rd_dma": {"": "unit-rd_dma"},
    "scan": {"mcs_crc32c.sv": "unit-crc32c", "mcs_join_walk.sv": "unit-join_walk",
             "mcs_integrity.sv": "top-crc_mismatch+top-flipped_bytes+top-payload_read_error",
             "mcs_zone_eval.sv": "top-pruning_terms+top-float_specials",
             "": "top-directory_codes+top-directory_read_error+top-pruning_terms+top-abort_policy"},
    "front": {"mcs_job_ctrl.sv": "unit-front", "mcs_sq_fetch.sv": "unit-front",
              "": "top-registers_reset+top-registers_busy+top-registers_w1c_race"
                  "+top-descriptor_errors+top-irq_coalesce+top-basic_job"},
    "err": {"": "top-structural_codes+top-qlog_full+top-host_abort+top-abort_policy"},
    "wr_dma": {"mcs_window_writer.sv": "unit-window_writer",
               "mcs_wr_ring.sv": "top-basic_job+top-result_ring_exact+top-result_ring_large"
                                 "+top-write_error_job+top-host_abort",
               "": "top-basic_job+top-result_ring_exact+top-write_error_job+top-host_abort"},
}


def test_for(unit, file_path):
    choices = TESTS[unit]
    return choices.get(os.path.basename(file_path), choices[""])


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
    if "rst_ni" in stripped or "$" in stripped or "assert" in stripped:
        return False
    return mutate(text) is not None


ASSIGNMENT = re.compile(r"^\s*(assign\s+)?[A-Za-z_][\w.\[\]:+\-' ]*?(<=|=)(?!=)")


def mutate(text):
    code = text.split("//")[0]
    # mutate only the right-hand side of an assignment
    start = 0
    match = ASSIGNMENT.match(code)
    if match:
        start = match.end()
    for old, new in OPERATORS:
        index = code.find(old, start)
        while index >= 0 and old == "!" and code[index:index + 2] == "!=":
            index = code.find(old, index + 2)
        if index >= 0:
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


def added_lines(root, revision, file_path):
    # line numbers of the working tree that are new since the revision
    diff = subprocess.run(["git", "-C", root, "diff", "-U0", revision, "--", file_path],
                          capture_output=True, text=True, check=True).stdout
    tracked = subprocess.run(["git", "-C", root, "cat-file", "-e", f"{revision}:{file_path}"],
                             capture_output=True).returncode == 0
    if not tracked:
        with open(os.path.join(root, file_path)) as handle:
            return set(range(1, sum(1 for _ in handle) + 1))
    numbers = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first = int(hunk.group(1))
        count = int(hunk.group(2)) if hunk.group(2) is not None else 1
        numbers.update(range(first, first + count))
    return numbers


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
    # a later draw can be limited to the lines of one feature
    parser.add_argument("--match", default="")
    # or to the lines added since a revision, in files whose path matches
    parser.add_argument("--since", default="")
    parser.add_argument("--files", default="")
    args = parser.parse_args()

    existing = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle][1:]
    taken = {(row[2], row[3]) for row in existing}
    wanted_units = args.units.split(",")
    feature = re.compile(args.match) if args.match else None
    files = re.compile(args.files) if args.files else None
    pool = [line for line in candidates(args.root)
            if line[0] in wanted_units and (line[1], str(line[2])) not in taken
            and (feature is None or feature.search(line[4]))
            and (files is None or files.search(line[1]))]
    if args.since:
        added = {}
        pool = [line for line in pool
                if line[2] in added.setdefault(line[1], added_lines(args.root, args.since, line[1]))]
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

    next_id = max([int(row[0][1:]) for row in existing], default=0) + 1
    rows = []
    for unit, file_path, number, kind, text in chosen:
        old, new, mutated = mutate(text)
        rows.append([f"M{next_id:02d}", unit, file_path, str(number), kind,
                     text.strip(), mutated.strip(), test_for(unit, file_path)])
        next_id += 1

    header = ["id", "unit", "file", "line", "class", "old", "new", "test"]
    with open(args.table, "w") as handle:
        handle.write("\t".join(header) + "\n")
        for row in existing + rows:
            handle.write("\t".join(row) + "\n")
    print(f"{len(rows)} rows added, {len(existing) + len(rows)} in the table")


if __name__ == "__main__":
    sys.exit(main())
