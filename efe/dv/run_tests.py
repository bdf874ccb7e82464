#!/usr/bin/env python3
# ==============================================================================
# run_tests.py : regression runner for every simulator
# ==============================================================================

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ERROR_LINE = re.compile(
    r"^(\[[^\]]*\]\s*)?(%?(error|fatal)\b|\S+:\d+:\s*(error|fatal)\b)",
    re.IGNORECASE | re.MULTILINE,
)
FAILED_LINE = re.compile(r"^TEST (\S+) FAILED with (\d+) failures", re.MULTILINE)
TESTBENCH_FAILURE = "efe_tb_common.svh"


# Known failures: each line of the list is a case name and a pattern. A line
# of the regression whose every reported failure matches a pattern, and whose
# failure count equals the failures reported, counts as known, not as passed.
def read_known(path):
    known = []
    if not path:
        return known
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        if len(fields) != 2:
            sys.exit(f"{path}:{number}: expected <case> <pattern>")
        known.append((fields[0], re.compile(fields[1])))
    return known


def known_cases(output, test, known):
    if not known:
        return None
    counted = FAILED_LINE.search(output)
    if counted and counted.group(1) == test:
        reported = int(counted.group(2))
    elif f"TEST {test} PASSED" in output:
        reported = 0
    else:
        return None
    failures = [line for line in output.splitlines()
                if re.match(r"^(\[[^\]]*\]\s*)?(ERROR:|%Error:)", line)]
    # The testbench counts its own failures, and bound checkers print theirs
    if not failures or sum(1 for line in failures if TESTBENCH_FAILURE in line) != reported:
        return None
    cases = set()
    for failure in failures:
        names = [name for name, pattern in known if pattern.search(failure)]
        if not names:
            return None
        cases.add(names[0])
    return sorted(cases)


class Line:
    def __init__(self, build, test, seed, cycles, extra=""):
        self.build = build
        self.test = test
        self.seed = seed
        self.cycles = cycles
        self.coverage_cycles = None
        kept = []
        for plusarg in extra.split():
            if plusarg.startswith("+coverage_cycles="):
                self.coverage_cycles = plusarg.split("=", 1)[1]
            else:
                kept.append(plusarg)
        self.extra = " ".join(kept)

    def name(self):
        label = f"{self.build} {self.test} {self.seed}"
        # the program tells lines of one test and seed apart
        for plusarg in self.extra.split():
            if plusarg.startswith("+program="):
                return label + " " + Path(plusarg.split("=", 1)[1]).stem
        return label


def read_list(path):
    lines = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split()
        if (len(fields) < 4 or not fields[2].isdigit() or not fields[3].isdigit()
                or not all(field.startswith("+") for field in fields[4:])):
            sys.exit(f"{path}:{number}: expected <build> <test> <seed> <cycles> [+plusarg ...]")
        line = Line(*fields[:4], " ".join(fields[4:]))
        if line.coverage_cycles is not None and not line.coverage_cycles.isdigit():
            sys.exit(f"{path}:{number}: +coverage_cycles needs a cycle count")
        lines.append(line)
    return lines


# Line selections: every line, none, the first line of each build and test,
# or for coverage every line with its own coverage cycle count and the first
# line of each build and test that has no such line.
def pick_lines(lines, mode):
    if mode == "all":
        return list(lines)
    if mode == "none":
        return []
    if mode not in ("first", "coverage"):
        sys.exit(f"unknown line selection {mode}")
    picked = []
    covered = set()
    if mode == "coverage":
        for line in lines:
            if line.coverage_cycles is not None:
                line.cycles = line.coverage_cycles
                picked.append(line)
                covered.add((line.build, line.test))
    for line in lines:
        if (line.build, line.test) not in covered:
            covered.add((line.build, line.test))
            picked.append(line)
    return picked


# ------------------------------------------------------------------------------
# Process control
# ------------------------------------------------------------------------------
class Slots:
    """Job slots shared by every step. A compile takes all of them, because
    the compiler runs as many jobs of its own."""

    def __init__(self, count):
        self.count = count
        self.free = count
        self.condition = threading.Condition()

    def take(self, count):
        count = min(count, self.count)
        with self.condition:
            self.condition.wait_for(lambda: self.free >= count)
            self.free -= count
        return count

    def give(self, count):
        with self.condition:
            self.free += count
            self.condition.notify_all()


def run_command(command, log_path, timeout):
    with open(log_path, "w") as log:
        log.write(f"# {command}\n")
        log.flush()
        process = subprocess.Popen(
            command, shell=True, stdout=log, stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL, start_new_session=True,
        )
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


class Simulator:
    def __init__(self, name, check, compile_command, run, lines, options):
        self.name = name
        self.check = check
        self.compile_command = compile_command
        self.run = run
        self.lines = lines
        self.options = options

    def folder(self, build, top):
        folder = Path(self.options.build_dir) / self.name / build
        return folder if top == self.options.top else folder / top

    def fields(self, build, top, line=None):
        testbench = self.options.testbench
        if top != self.options.top:
            testbench = str(Path(self.options.unit_dir) / f"{top}.sv")
        fields = {
            "sources": f"{self.options.sources[build]} {testbench}",
            "dir": str(self.folder(build, top)),
            "top": top,
            "dut": self.options.dut,
            "build": build,
            "plusargs": "",
        }
        if line is not None:
            fields["seed"] = line.seed
            fields["test"] = line.test
            fields["plusargs"] = (f"+test={line.test} +seed={line.seed} "
                                  f"+cycles={line.cycles} {line.extra} {self.options.plusargs}")
        return fields

    def prepare(self, build, top):
        folder = self.folder(build, top)
        (folder / "logs").mkdir(parents=True, exist_ok=True)
        for step, template in (("check", self.check), ("compile", self.compile_command)):
            if not template:
                continue
            log_path = folder / f"{step}.log"
            taken = self.options.slots.take(self.options.jobs if step == "compile" else 1)
            try:
                status = run_command(template.format(**self.fields(build, top)), log_path,
                                     self.options.build_timeout)
            finally:
                self.options.slots.give(taken)
            if status != 0:
                return f"build error, see {log_path}"
        return None

    def run_line(self, line):
        top = self.options.top_of(line)
        log_path = (self.folder(line.build, top) / "logs" /
                    ("_".join(line.name().split()[1:]) + ".log"))
        taken = self.options.slots.take(1)
        started = time.monotonic()
        try:
            status = run_command(self.run.format(**self.fields(line.build, top, line)),
                                 log_path, self.options.timeout)
        finally:
            self.options.slots.give(taken)
        seconds = time.monotonic() - started
        if status is None:
            return "timeout", f"no end after {self.options.timeout} s", log_path, seconds
        output = log_path.read_text(errors="replace")
        if status != 0 or ERROR_LINE.search(output) or f"TEST {line.test} PASSED" not in output:
            cases = known_cases(output, line.test, self.options.known)
            if cases:
                return "known", " ".join(cases), log_path, seconds
        if status != 0:
            return "fail", f"exit status {status}", log_path, seconds
        if ERROR_LINE.search(output):
            return "fail", "error reported", log_path, seconds
        if f"TEST {line.test} PASSED" not in output:
            return "fail", "no PASSED line", log_path, seconds
        return "pass", "", log_path, seconds


# ------------------------------------------------------------------------------
# Main
# ------------------------------------------------------------------------------
def parse_arguments():
    parser = argparse.ArgumentParser(description="Run the regression list.")
    parser.add_argument("--list", required=True)
    parser.add_argument("--build-dir", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--top", required=True)
    parser.add_argument("--dut", required=True)
    parser.add_argument("--plusargs", default="")
    parser.add_argument("--sources", action="append", default=[])
    parser.add_argument("--testbench", required=True)
    parser.add_argument("--unit-dir", default="dv/unit")
    parser.add_argument("--results", default=None)
    parser.add_argument("--known", default=None)
    for option in ("--simulator", "--check", "--compile", "--run", "--lines"):
        parser.add_argument(option, action="append", default=[])
    options = parser.parse_args()
    options.sources = dict(item.split("=", 1) for item in options.sources)
    options.slots = Slots(max(1, options.jobs))
    options.known = read_known(options.known)

    # A test named after a unit testbench runs that testbench alone
    def top_of(line):
        unit = Path(options.unit_dir) / f"{line.test}.sv"
        return line.test if unit.is_file() else options.top
    options.top_of = top_of
    counts = {len(options.simulator), len(options.check), len(options.compile),
              len(options.run), len(options.lines)}
    if len(counts) != 1:
        parser.error("each --simulator needs --check, --compile, --run and --lines")
    return options


def main():
    options = parse_arguments()
    if not Path(options.list).is_file():
        print(f"regression list {options.list} not found")
        print("0 passed, 1 failed")
        return 1
    lines = read_list(options.list)
    simulators = [Simulator(*fields, options) for fields in zip(
        options.simulator, options.check, options.compile, options.run, options.lines)]

    jobs = []
    for simulator in simulators:
        for line in pick_lines(lines, simulator.lines):
            if line.build not in options.sources:
                sys.exit(f"no sources for build {line.build}")
            jobs.append((simulator, line))
    if not jobs:
        print("no test line selected")
        print("0 passed, 1 failed")
        return 1

    results = []

    def record(simulator, line, verdict, reason, log_path, seconds):
        results.append((simulator.name, line, verdict, reason, log_path))
        text = f"{verdict.upper():7} {simulator.name:9} {line.name()} ({seconds:.0f} s)"
        if verdict != "pass":
            text += f" {reason}" if verdict == "build" else f" {reason}, log {log_path}"
        print(text, flush=True)

    # Build each simulator and build once, then warm it with its first line.
    # A simulator with a compile step needs no warming, so all its lines start
    # together once it is built.
    groups = {}
    for simulator, line in jobs:
        groups.setdefault((simulator, line.build, options.top_of(line)), []).append(line)

    def first_phase(simulator, build, top):
        problem = simulator.prepare(build, top)
        if problem or simulator.compile_command:
            return (simulator, build, top), problem, None
        first = groups[(simulator, build, top)][0]
        return (simulator, build, top), None, simulator.run_line(first)

    remaining = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for future in concurrent.futures.as_completed(
                [pool.submit(first_phase, *key) for key in groups]):
            key, problem, outcome = future.result()
            simulator = key[0]
            group = groups[key]
            if problem:
                for line in group:
                    record(simulator, line, "build", problem, "-", 0)
                continue
            if outcome is None:
                remaining += [(simulator, line) for line in group]
                continue
            record(simulator, group[0], *outcome)
            remaining += [(simulator, line) for line in group[1:]]

        futures = {pool.submit(simulator.run_line, line): (simulator, line)
                   for simulator, line in remaining}
        for future in concurrent.futures.as_completed(futures):
            record(*futures[future], *future.result())

    if options.results:
        with open(options.results, "w") as table:
            for simulator_name, line, verdict, reason, log_path in results:
                table.write(f"{simulator_name}\t{line.build}\t{line.test}\t{line.seed}\t"
                            f"{verdict}\t{reason}\n")

    passed = sum(1 for result in results if result[2] == "pass")
    known = sum(1 for result in results if result[2] == "known")
    failed = len(results) - passed - known
    print(f"{passed} passed, {known} known failures, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
