#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the tree and runs its test."""
import argparse
import concurrent.futures
import os
import pty
import select
import shutil
import signal
import subprocess
import sys
import threading
import time
import tty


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


SLOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "slot.sh")


class Slot:
    # Holds a processor slot of the make call while the block runs. The slot script holds it
    # for a shell that writes one line and then waits for the end of its input, so the time
    # limit of a run starts once the slot is taken, and the slot is freed when this process
    # ends in any way.

    def __init__(self, priority):
        self.priority = priority
        self.holder = None

    def __enter__(self):
        if os.environ.get("MCS_SLOTS"):
            self.holder = subprocess.Popen(
                ["bash", SLOT, str(self.priority), "sh", "-c", "echo; exec cat > /dev/null"],
                stdin=subprocess.PIPE, stdout=subprocess.PIPE)
            self.holder.stdout.readline()
        return self

    def __exit__(self, *error):
        if self.holder:
            self.holder.stdin.close()
            self.holder.wait()
            self.holder.stdout.close()


def group_seconds(group):
    # processor time of the live processes of a group, with that of the children they reaped
    ticks = 0
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[2]) == group:
            ticks += sum(int(field) for field in fields[11:15])
    return ticks / os.sysconf("SC_CLK_TCK")


def run_capped(command, cwd, log, timeout=None, stop=None):
    # The command gets a process group of its own, so that a time-out also ends the test that
    # make started. With stop, the output goes through a terminal, to which the harness prints
    # line by line, and the first line that stop accepts ends the run with status None.
    if stop is None:
        reader, writer = os.pipe()
    else:
        reader, writer = pty.openpty()
        tty.setraw(writer)
    process = subprocess.Popen(command, cwd=cwd, stdin=subprocess.DEVNULL, stdout=writer,
                               stderr=writer, env=MAKE_ENV, start_new_session=True)
    os.close(writer)
    deadline = None if timeout is None else time.monotonic() + timeout
    written = 0
    pending = b""
    stopped = False
    seconds = None
    try:
        while True:
            wait = None if deadline is None else max(0.0, deadline - time.monotonic())
            if not select.select([reader], [], [], wait)[0]:
                seconds = group_seconds(process.pid)
                os.killpg(process.pid, signal.SIGKILL)
                expired = subprocess.TimeoutExpired(command, timeout)
                expired.seconds = seconds
                raise expired
            try:
                chunk = os.read(reader, 1 << 16)
            except OSError:
                # a terminal whose last writer has gone
                chunk = b""
            if not chunk:
                break
            # a mutant can make a test print without end, so only the start of its output is kept
            if written < LOG_LIMIT:
                log.write(chunk[:LOG_LIMIT - written])
                written += len(chunk)
            if stop is not None:
                lines = (pending + chunk).split(b"\n")
                pending = lines.pop()
                if any(stop(line) for line in lines):
                    seconds = group_seconds(process.pid)
                    os.killpg(process.pid, signal.SIGKILL)
                    stopped = True
                    break
    finally:
        os.close(reader)
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
        if seconds is None:
            seconds = usage.ru_utime + usage.ru_stime
    return (None if stopped else process.returncode), seconds


def top_failure(line):
    # the top-level harness prints a failed check so, and then always ends with a failure
    return line.startswith(b"error: ")


class Builds:
    # The first build of each target runs alone. The harness and model objects are the same in
    # every copy, so once one build of a target has passed, the others take them from the cache.

    def __init__(self):
        self.lock = threading.Lock()
        self.first = {}
        self.passed = set()

    def build(self, destination, target, log):
        with self.lock:
            gate = None if target in self.passed else self.first.setdefault(target, threading.Lock())
        if gate is None:
            return self.make(destination, target, log)
        with gate:
            status, seconds = self.make(destination, target, log)
            if status == 0:
                with self.lock:
                    self.passed.add(target)
        return status, seconds

    def make(self, destination, target, log):
        with Slot(30):
            return run_capped(["make", "-s", target, "BUILD=" + os.path.join(destination, "build"),
                               "JOBS=2", "SIM_CCACHE=1"], destination, log)


def build_target(target):
    return "build-" + target if target.startswith("unit-") else "top"


def run_one(root, work, row, timeout, builds):
    started = time.monotonic()
    outcome, log_path, seconds = run_steps(root, work, row, timeout, builds)
    return row["id"], outcome, log_path, time.monotonic() - started, seconds


def run_steps(root, work, row, timeout, builds):
    destination = os.path.join(work, row["id"])
    copy_tree(root, destination, work)
    if not apply(destination, row):
        return "line gone", "", 0.0
    build = os.path.join(destination, "build")
    log_path = os.path.join(work, row["id"] + ".log")
    seconds = 0.0
    built = set()
    with open(log_path, "wb") as log:
        # each testbench is built when its first test is due, so one that a test before it
        # kills is never built
        for target in row["test"].split("+"):
            needed = build_target(target)
            if needed not in built:
                status, spent = builds.build(destination, needed, log)
                seconds += spent
                if status != 0:
                    return "does not build", log_path, seconds
                built.add(needed)
            stop = top_failure if target.startswith("top-") else None
            try:
                with Slot(50):
                    result, spent = run_capped(["make", "-s", target, "BUILD=" + build],
                                               destination, log, timeout, stop)
            except subprocess.TimeoutExpired as expired:
                return "timed out", log_path, seconds + expired.seconds
            seconds += spent
            # a test that fails, on a check, an assertion or its cycle watchdog, kills; a
            # top-level test is stopped at its first failed check
            if result != 0:
                return "killed by " + target, log_path, seconds
    return "survived", log_path, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--enabled", default="dv/mutants/enabled.txt")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    # wall seconds per test target, from the moment it holds its processor slot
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

    MAKE_ENV["CCACHE_DIR"] = os.path.join(work, "ccache")
    # paths below the tree are hashed relative to it, so that every copy finds the objects
    MAKE_ENV["CCACHE_BASEDIR"] = work
    results = {}
    durations = {}
    processor = {}
    builds = Builds()

    # longest first: mutants that need the top-level build, then by their number of tests
    def cost(row):
        targets = row["test"].split("+")
        return (any(target.startswith("top-") for target in targets), len(targets))

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, root, work, row, args.timeout, builds)
                   for row in sorted(rows, key=cost, reverse=True)]
        for future in concurrent.futures.as_completed(futures):
            name, outcome, log_path, seconds, spent = future.result()
            results[name] = outcome
            durations[name] = seconds
            processor[name] = spent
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
        print(f"{row['id']} {row['unit']:7} {outcome}{note}, {durations[row['id']]:.0f} s, "
              f"{processor[row['id']]:.0f} s of processor time")
    killed = sum(1 for outcome in results.values() if outcome.startswith("killed"))
    print(f"mutants: {killed} killed of {len(rows)}, {failed} unresolved")
    print(f"make mutants took {int(time.monotonic() - started) // 60} min "
          f"{int(time.monotonic() - started) % 60} s, with "
          f"{sum(processor.values()) / 60:.0f} min of processor time")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
