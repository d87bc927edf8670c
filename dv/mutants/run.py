#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the tree and runs its test."""
import argparse
import concurrent.futures
import os
import resource
import shutil
import subprocess
import sys
import threading
import time


def load(table):
    with open(table) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle]
    header = rows[0]
    return [dict(zip(header, row)) for row in rows[1:]]


def copy_tree(root, destination, work):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    # a build folder of another name that holds the work folder is left out as well
    skipped = set()
    relative = os.path.relpath(work, root)
    if not relative.startswith(os.pardir):
        skipped.add(os.path.join(root, relative.split(os.sep)[0]))
    patterns = shutil.ignore_patterns("build", "build-*", ".git")

    def ignore(folder, names):
        return set(patterns(folder, names)) | {name for name in names
                                               if os.path.join(folder, name) in skipped}

    shutil.copytree(root, destination, ignore=ignore)


def apply(destination, row):
    path = os.path.join(destination, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        lines = handle.readlines()
    # the line is found by its text, nearest to where it was drawn
    drawn = int(row["line"]) - 1
    # compared with white space folded, so that reformatting keeps the line
    wanted = " ".join(row["old"].split())
    matches = [number for number, text in enumerate(lines) if " ".join(text.split()) == wanted]
    if not matches:
        return False
    index = min(matches, key=lambda number: abs(number - drawn))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


LOG_LIMIT = 20 << 20


# CI runs the stages under make -j, whose job server and output sync the makes here must
# not share
MAKE_ENV = {name: value for name, value in os.environ.items()
            if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}


def run_capped(command, cwd, log, timeout=None):
    # a mutant can make a test print without end, so only the start of its output is kept
    process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               env=MAKE_ENV)
    written = 0
    deadline = None if timeout is None else time.monotonic() + timeout
    while True:
        if deadline is not None and time.monotonic() > deadline:
            process.kill()
            process.wait()
            raise subprocess.TimeoutExpired(command, timeout)
        chunk = process.stdout.read1(1 << 16)
        if not chunk:
            break
        if written < LOG_LIMIT:
            log.write(chunk[:LOG_LIMIT - written])
            written += len(chunk)
    return process.wait()


def run_one(root, work, row, timeout, build_slots):
    started = time.monotonic()
    name, outcome, log_path = run_steps(root, work, row, timeout, build_slots)
    return name, outcome, log_path, time.monotonic() - started


def run_steps(root, work, row, timeout, build_slots):
    destination = os.path.join(work, row["id"])
    copy_tree(root, destination, work)
    if not apply(destination, row):
        return row["id"], "line gone", ""
    build = os.path.join(destination, "build")
    targets = row["test"].split("+")
    log_path = os.path.join(work, row["id"] + ".log")
    with open(log_path, "wb") as log:
        build_targets = sorted({"build-" + target if target.startswith("unit-") else "top"
                                for target in targets})
        for build_target in build_targets:
            with build_slots:
                built = run_capped(["make", "-s", build_target, "BUILD=" + build, "JOBS=2",
                                    "SIM_CCACHE=1"], destination, log)
            if built != 0:
                return row["id"], "does not build", log_path
        for target in targets:
            try:
                result = run_capped(["make", "-s", target, "BUILD=" + build], destination, log,
                                    timeout)
            except subprocess.TimeoutExpired:
                return row["id"], "timed out", log_path
            # a test that fails, on a check, an assertion or its cycle watchdog, kills
            if result != 0:
                return row["id"], "killed by " + target, log_path
    return row["id"], "survived", log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--enabled", default="dv/mutants/enabled.txt")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    # wall seconds per test target, generous because CI runs this stage at low priority
    # beside the others
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--only", default="", help="comma-separated mutant ids")
    args = parser.parse_args()

    started = time.monotonic()
    root = os.getcwd()
    with open(args.enabled) as handle:
        enabled = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
    waived = {}
    if os.path.exists(args.waivers):
        with open(args.waivers) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    name, reason = line.rstrip("\n").split(None, 1)
                    waived[name] = reason
    if len(waived) > 2:
        print("more than two waived mutants")
        return 1

    rows = [row for row in load(args.table) if row["unit"] in enabled]
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    os.makedirs(args.work, exist_ok=True)
    work = os.path.abspath(args.work)

    # The harness objects are the same in every copy, so the compiler cache holds them once
    # the unmutated tree has been built. Paths below the tree are hashed relative to it.
    MAKE_ENV["CCACHE_DIR"] = os.path.join(work, "ccache")
    MAKE_ENV["CCACHE_BASEDIR"] = work
    base = os.path.join(work, "base")
    copy_tree(root, base, work)
    build_targets = sorted({"build-" + target if target.startswith("unit-") else "top"
                            for row in rows for target in row["test"].split("+")})

    def build_base(build_target):
        log_path = os.path.join(work, "base-" + build_target + ".log")
        with open(log_path, "wb") as log:
            status = run_capped(["make", "-s", build_target, "BUILD=" + os.path.join(base, "build"),
                                 "JOBS=2", "SIM_CCACHE=1"], base, log)
        return build_target, status, log_path

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        for build_target, status, log_path in pool.map(build_base, build_targets):
            if status != 0:
                print(f"the unmutated tree does not build {build_target}, see {log_path}")
                return 1
    shutil.rmtree(base, ignore_errors=True)
    results = {}
    durations = {}
    # Builds run half as many at a time as mutants, because at low priority a build can
    # wait long for a core and holds its memory meanwhile.
    build_slots = threading.BoundedSemaphore(max(1, args.jobs // 2))

    # longest first: mutants that need the top-level build, then by their number of tests
    def cost(row):
        targets = row["test"].split("+")
        return (any(target.startswith("top-") for target in targets), len(targets))

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, root, work, row, args.timeout,
                               build_slots)
                   for row in sorted(rows, key=cost, reverse=True)]
        for future in concurrent.futures.as_completed(futures):
            name, outcome, log_path, seconds = future.result()
            results[name] = outcome
            durations[name] = seconds
            shutil.rmtree(os.path.join(args.work, name), ignore_errors=True)

    failed = 0
    for row in rows:
        outcome = results[row["id"]]
        note = ""
        if not outcome.startswith("killed"):
            if row["id"] in waived:
                note = " (waived: " + waived[row["id"]] + ")"
            else:
                failed += 1
        print(f"{row['id']} {row['unit']:7} {outcome}{note}, {durations[row['id']]:.0f} s")
    killed = sum(1 for outcome in results.values() if outcome.startswith("killed"))
    print(f"mutants: {killed} killed of {len(rows)}, {failed} unresolved")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"make mutants took {int(time.monotonic() - started) // 60} min "
          f"{int(time.monotonic() - started) % 60} s, with "
          f"{(usage.ru_utime + usage.ru_stime) / 60:.0f} min of processor time")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
