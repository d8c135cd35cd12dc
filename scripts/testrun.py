#!/usr/bin/env python3
# =============================================================================
# testrun.py : run one simulation and report a test suite
# =============================================================================

import argparse
import fcntl
import os
import re
import resource
import signal
import subprocess
import sys
import time
from pathlib import Path

SKIPPED = {".git", "build"}
# The limit of a run counts the simulator's CPU time, so that a loaded
# machine does not end a run early. The wall clock stops a run only at this
# multiple of the limit.
WALL_FACTOR = 5
KNOWN_ENTRY = re.compile(r"^\s*[-*+]\s+``([A-Za-z0-9_]+)(?::([0-9]+))?``")
FAILING_SECTION = "Failing tests"


# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------

def verdict(log_text, returncode, status_words, refused_word, timed_out):
    if timed_out:
        return "timeout", timed_out
    if status_words[:1] == [refused_word]:
        return "build error", "the sources did not compile"
    if returncode < 0:
        return "crashed", f"simulator ended by signal {-returncode}"
    failed = re.search(r"^.*TEST FAILED.*$", log_text, re.MULTILINE)
    if failed:
        return "failed", failed.group(0).strip()
    if returncode != 0:
        return "failed", f"simulator exit code {returncode}"
    if not re.search(r"^\s*TEST PASSED\s*$", log_text, re.MULTILINE):
        return "failed", "no TEST PASSED line"
    return "passed", ""


def take_slots(slot_dir, wanted, count):
    """Hold `wanted` of `count` lock files, so that large simulations share
    the machine's memory; locks are taken in order, so no two runs deadlock"""
    slot_dir.mkdir(parents=True, exist_ok=True)
    held = []
    while len(held) < wanted:
        for index in range(count):
            if len(held) == wanted:
                break
            if index in [number for number, _ in held]:
                continue
            handle = open(slot_dir / f"slot{index}", "w")
            blocking = wanted > 1
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | (0 if blocking else fcntl.LOCK_NB))
                held.append((index, handle))
            except BlockingIOError:
                handle.close()
        if len(held) < wanted:
            time.sleep(1)
    return held


def held_slots(args):
    """Take the run's memory slots, which are held until the process ends"""
    if args.slots <= 0:
        return []
    return take_slots(Path(args.slot_dir), min(args.slots, args.slot_count), args.slot_count)


def command_of(args):
    return args.command[1:] if args.command[:1] == ["--"] else args.command


def add_slot_arguments(parser):
    parser.add_argument("--slots", type=int, default=0)
    parser.add_argument("--slot-count", type=int, default=2)
    parser.add_argument("--slot-dir", default="build/test/.slots")


def record(run_dir, test, seed, result, seconds, reason, cpu=0.0):
    (run_dir / "result").write_text(f"{result}\t{seconds:.1f}\t{reason}\t{cpu:.1f}\n")
    print(f"{test:<24} {seed:>6}  {result:<12} {seconds:7.1f} s {cpu:7.1f} s of CPU  {reason}")


def run(args):
    root = Path.cwd()
    run_dir = Path(args.dir).resolve()
    run_dir.mkdir(parents=True, exist_ok=True)
    for name in ("result", "sim.log", "status.txt"):
        (run_dir / name).unlink(missing_ok=True)

    # A test that runs from a compiled model fails as a build error when
    # the model did not build
    if args.model and model_state(Path(args.model)) != "built":
        record(run_dir, args.test, args.seed, "build error", 0.0,
               f"model not built, see {Path(args.model).parent / 'build.log'}")
        return

    slots = held_slots(args)

    # The run folder sees the tree through links, so that file lists resolve
    # and files the testbench writes stay in the folder
    for entry in root.iterdir():
        link = run_dir / entry.name
        if entry.name not in SKIPPED and not link.is_symlink():
            link.symlink_to(entry)

    command = command_of(args)
    start = time.monotonic()
    cpu_start = children_cpu()
    timed_out = ""
    cpu_limit = max(1, int(args.timeout))

    def start_process():
        os.setpgrp()
        resource.setrlimit(resource.RLIMIT_CPU, (cpu_limit, cpu_limit + 10))
    # The simulator gets a process group of its own but stays in the
    # session of make. A session of its own would also give it a scheduling
    # group of its own under the kernel's autogroups, where it would take a
    # full share of the machine beside the whole of make ci, whatever its
    # nice value.
    with open(run_dir / "sim.log", "w") as log:
        process = subprocess.Popen(command, cwd=run_dir, stdout=log,
                                   stderr=subprocess.STDOUT,
                                   preexec_fn=start_process)

        # The simulator has its own process group, so it must be ended here
        # when make is interrupted
        def stop(number, frame):
            os.killpg(process.pid, signal.SIGKILL)
            sys.exit(128 + number)
        signal.signal(signal.SIGTERM, stop)
        signal.signal(signal.SIGINT, stop)

        try:
            returncode = process.wait(timeout=WALL_FACTOR * args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            returncode = process.wait()
            timed_out = "wall-clock limit reached"
    seconds = time.monotonic() - start
    cpu = children_cpu() - cpu_start

    # A process past its CPU limit gets SIGXCPU, and SIGKILL past the hard
    # limit. A wrapper around the simulator would pass on an exit code
    # instead, so a run without a verdict of the testbench that used up its
    # CPU time is taken as a timeout too.
    log_text = (run_dir / "sim.log").read_text(errors="replace")
    decided = re.search(r"^\s*TEST (PASSED|FAILED)", log_text, re.MULTILINE)
    if not timed_out and (returncode == -signal.SIGXCPU or (cpu >= cpu_limit and not decided)):
        timed_out = "CPU-time limit reached"
    status_file = run_dir / "status.txt"
    status_words = status_file.read_text().split() if status_file.exists() else []
    result, reason = verdict(log_text, returncode, status_words,
                             args.refused, timed_out)
    record(run_dir, args.test, args.seed, result, seconds, reason, cpu)


# -----------------------------------------------------------------------------
# Compiled models
# -----------------------------------------------------------------------------

def model_state(status_file):
    words = status_file.read_text().split() if status_file.is_file() else []
    return words[0] if words else "missing"


def children_cpu():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def split_steps(command):
    steps = [[]]
    for word in command:
        if word == "--then":
            steps.append([])
        else:
            steps[-1].append(word)
    return [step for step in steps if step]


def model(args):
    """Compile one model and write its state (built or failed) into the
    status file; the build log stays beside it.
    The command may hold several steps joined by --then, which run in turn
    until one fails."""
    status_file = Path(args.status)
    status_file.parent.mkdir(parents=True, exist_ok=True)
    status_file.unlink(missing_ok=True)
    for needed in args.needs:
        if model_state(Path(needed)) != "built":
            status_file.write_text("failed\t0.0\n")
            print(f"model {args.name:<40} failed: {needed} was not built")
            return
    command = command_of(args)
    log_path = status_file.parent / "build.log"
    slots = held_slots(args)
    start = time.monotonic()
    returncode = 0
    with open(log_path, "w") as log:
        for step in split_steps(command):
            step_start = time.monotonic()
            cpu_start = children_cpu()
            log.write(f"step: {' '.join(step)}\n")
            log.flush()
            returncode = subprocess.run(step, stdout=log, stderr=subprocess.STDOUT).returncode
            log.write(f"step took {time.monotonic() - step_start:.1f} s "
                      f"({children_cpu() - cpu_start:.1f} s of CPU), exit code {returncode}\n")
            log.flush()
            if returncode != 0:
                break
    seconds = time.monotonic() - start
    state = "built" if returncode == 0 else "failed"
    status_file.write_text(f"{state}\t{seconds:.1f}\n")
    peak_gb = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 1024 ** 2
    print(f"model {args.name:<40} {state:<7} {seconds:7.1f} s, {children_cpu():.0f} s of CPU, "
          f"largest process {peak_gb:.1f} GB")
    if returncode != 0:
        print("".join(log_path.read_text(errors="replace").splitlines(keepends=True)[-20:]))


def model_make(args):
    """Write the makefile that the model's own makefile includes for its
    hierarchical blocks: the block library and its rule, and the largest
    C++ files, which are compiled without optimization. Those include the
    precompiled header's source, since gcc refuses a header precompiled at
    another level."""
    model_dir = Path(args.dir)
    library = Path(args.library)
    lines = [f"VM_HIER_LIBS := {library}", "",
             f"{library}:",
             f"\t$(MAKE) -C {library.parent} -f {args.library_makefile} {library.name} "
             f"OPT_FAST={args.library_opt} OPT_SLOW={args.library_slow_opt or args.library_opt}", ""]
    large = sorted(path for path in model_dir.glob(f"{args.prefix}*.cpp")
                   if path.stat().st_size > args.large_kb * 1024)
    for path in large:
        for speed in ("FAST", "SLOW"):
            lines.append(f"{path.stem}.o: override OPT_{speed} = -O0")
            lines.append(f"{path.stem}.o: override VK_PCH_I_{speed} = -include {args.prefix}__pch.h")
    (model_dir / f"{args.prefix}_hier.mk").write_text("\n".join(lines) + "\n")
    sizes = ", ".join(f"{path.name} ({path.stat().st_size // 1024} kB)" for path in large)
    print(f"compiled without optimization: {sizes or 'none'}")


def hold(args):
    """Run a command while holding memory slots, with its exit code"""
    slots = held_slots(args)
    return subprocess.run(command_of(args)).returncode


# -----------------------------------------------------------------------------
# Suite report
# -----------------------------------------------------------------------------

def known_issues(path):
    """Entries of the failing-tests section of the known-issues list, so that
    a test named at the head of an item of another section is not excused"""
    entries = {}
    if not path or not Path(path).is_file():
        return entries
    lines = Path(path).read_text().splitlines()
    section = ""
    for index, line in enumerate(lines):
        if index + 1 < len(lines) and re.fullmatch(r"=+", lines[index + 1]) and line.strip():
            section = line.strip()
        match = KNOWN_ENTRY.match(line)
        if match and section == FAILING_SECTION:
            entries[(match.group(1), match.group(2))] = line.strip()
    return entries


def report(args):
    known = known_issues(args.known)
    if args.known and not Path(args.known).is_file():
        print(f"note: {args.known} not found, so no failure is a known issue")

    if not args.runs:
        print("no test runs selected")
    rows = []
    cpu_seconds = 0.0
    for entry in args.runs:
        test, seed = entry.split(":")
        result_file = Path(args.build) / test / seed / "result"
        if result_file.is_file():
            fields = result_file.read_text().rstrip("\n").split("\t")
            result, seconds, reason, cpu = (fields + ["", "", ""])[:4]
        else:
            result, seconds, reason, cpu = "failed", "", "no result recorded", ""
        listed = (test, None) in known or (test, seed) in known
        rows.append((test, seed, result, seconds, reason, listed))
        cpu_seconds += float(cpu or 0)

    print()
    print(f"{'test':<24} {'seed':>6}  {'result':<28} {'time':>9}")
    print("-" * 72)
    for test, seed, result, seconds, reason, listed in rows:
        shown = result
        if result != "passed" and listed:
            shown = f"{result} (known issue)"
        time_text = f"{seconds} s" if seconds else "-"
        print(f"{test:<24} {seed:>6}  {shown:<28} {time_text:>9}")
    print("-" * 72)

    passed = sum(1 for row in rows if row[2] == "passed")
    failed = len(rows) - passed
    unexpected = [row for row in rows if row[2] != "passed" and not row[5]]
    expected = failed - len(unexpected)

    for (test, seed), line in sorted(known.items(), key=lambda item: str(item[0])):
        covered = [row for row in rows
                   if row[0] == test and (seed is None or row[1] == seed)]
        if covered and all(row[2] == "passed" for row in covered):
            name = test if seed is None else f"{test}:{seed}"
            print(f"listed as a known issue but passing now: {name}")
    for test, seed, result, _, reason, _ in unexpected:
        print(f"unexpected: {test} seed {seed} {result}: {reason}")
    if expected:
        print(f"{expected} of the failures are listed known issues")
    print(f"{passed} passed, {failed} failed")
    print(f"runs took {cpu_seconds:.0f} s of CPU in all")
    return 1 if unexpected or not rows else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="action", required=True)

    run_parser = commands.add_parser("run")
    run_parser.add_argument("--dir", required=True)
    run_parser.add_argument("--test", required=True)
    run_parser.add_argument("--seed", required=True)
    run_parser.add_argument("--timeout", type=float, required=True)
    run_parser.add_argument("--refused", required=True)
    add_slot_arguments(run_parser)
    run_parser.add_argument("--model", default="")
    run_parser.add_argument("command", nargs=argparse.REMAINDER)

    model_parser = commands.add_parser("model")
    model_parser.add_argument("--name", required=True)
    model_parser.add_argument("--status", required=True)
    model_parser.add_argument("--needs", action="append", default=[])
    add_slot_arguments(model_parser)
    model_parser.add_argument("command", nargs=argparse.REMAINDER)

    model_make_parser = commands.add_parser("model-make")
    model_make_parser.add_argument("--dir", required=True)
    model_make_parser.add_argument("--prefix", required=True)
    model_make_parser.add_argument("--library", required=True)
    model_make_parser.add_argument("--library-makefile", required=True)
    model_make_parser.add_argument("--library-opt", required=True)
    model_make_parser.add_argument("--library-slow-opt", default="")
    model_make_parser.add_argument("--large-kb", type=int, required=True)

    hold_parser = commands.add_parser("hold")
    add_slot_arguments(hold_parser)
    hold_parser.add_argument("command", nargs=argparse.REMAINDER)

    report_parser = commands.add_parser("report")
    report_parser.add_argument("--build", required=True)
    report_parser.add_argument("--known", default="")
    report_parser.add_argument("runs", nargs="*")

    args = parser.parse_args()
    if args.action == "run":
        run(args)
        return 0
    if args.action == "model":
        model(args)
        return 0
    if args.action == "model-make":
        model_make(args)
        return 0
    if args.action == "hold":
        return hold(args)
    return report(args)


if __name__ == "__main__":
    sys.exit(main())
