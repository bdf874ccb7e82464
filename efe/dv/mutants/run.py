#!/usr/bin/env python3
# ==============================================================================
# run.py : run mutant rows against their tests
# ==============================================================================

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

TREE = ["Makefile", "rtl", "dv", "sw"]
# Models of the macros that a build's RTL instantiates, read by a proof as
# black boxes of the same ports
MACRO_LISTS = {"large": ["dv/macros.f"]}
MAX_WAIVED = 2
REQUIRED_ROWS = 30
WAIVER = re.compile(r"^#\s*Waived row (\d+):\s*\S")
PROOF = re.compile(r"^#\s*Proof of row (\d+):\s*(\w.*)$")
ERROR_LINE = re.compile(
    r"^(\[[^\]]*\]\s*)?(%?(error|fatal)\b|\S+:\d+:\s*(error|fatal)\b)",
    re.IGNORECASE | re.MULTILINE,
)


# ------------------------------------------------------------------------------
# Table and regression list
# ------------------------------------------------------------------------------
def read_table(path):
    text = Path(path).read_text().splitlines()
    header = [line for line in text if line.startswith("#")]
    rows = list(csv.DictReader(line for line in text if not line.startswith("#")))
    return header, rows


def regression_lines(path):
    lines = []
    for text in Path(path).read_text().splitlines():
        fields = text.split("#", 1)[0].split()
        if fields:
            lines.append(fields)
    return lines


def test_line(row, listed):
    """The row's first regression line of its build and test, with the row's
    own cycle count where it gives one."""
    for fields in listed:
        if len(fields) >= 4 and fields[0] == row["build"] and fields[1] == row["test"]:
            fields = list(fields)
            if row.get("cycles"):
                fields[3] = row["cycles"]
            return " ".join(fields)
    return None


# ------------------------------------------------------------------------------
# Tree copies
# ------------------------------------------------------------------------------
def copy_tree(source, destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    for name in TREE:
        path = source / name
        if path.is_dir():
            shutil.copytree(path, destination / name,
                            ignore=shutil.ignore_patterns("__pycache__"))
        elif path.exists():
            shutil.copy2(path, destination / name)



def is_word(character):
    return character.isalnum() or character in "_$'"


def code_tokens(text):
    """Characters of the code outside comments, with white space kept only as
    one blank between two word characters, and the offset of each in the text."""
    characters, offsets = [], []
    index = 0
    pending_space = False
    while index < len(text):
        if text.startswith("//", index):
            index = text.find("\n", index)
            if index < 0:
                break
            continue
        if text[index].isspace():
            pending_space = True
            index += 1
            continue
        if pending_space and characters and is_word(characters[-1]) and is_word(text[index]):
            characters.append(" ")
            offsets.append(index)
        pending_space = False
        characters.append(text[index])
        offsets.append(index)
        index += 1
    return "".join(characters), offsets


def find_place(text, row):
    """The span of the row's old code in the text, or None when it is gone.

    White space is folded, so a line that the formatter aligned or wrapped
    afresh keeps its row. Of several places, the nearest to the row's line
    number is taken."""
    code, offsets = code_tokens(text)
    old = code_tokens(row["old"])[0]
    places = []
    found = code.find(old)
    while found >= 0:
        after = found + len(old)
        if ((found == 0 or not (is_word(code[found - 1]) and is_word(old[0]))) and
                (after == len(code) or not (is_word(code[after]) and is_word(old[-1])))):
            places.append(found)
        found = code.find(old, found + 1)
    if not places:
        return None
    wanted = int(row["line"])
    place = min(places, key=lambda item: abs(text.count("\n", 0, offsets[item]) + 1 - wanted))
    return offsets[place], offsets[place + len(old) - 1] + 1


def line_present(tree, row):
    path = tree / row["file"]
    return path.exists() and find_place(path.read_text(), row) is not None


def apply_row(tree, row):
    path = tree / row["file"]
    if not path.exists():
        return False
    text = path.read_text()
    span = find_place(text, row)
    if span is None:
        return False
    path.write_text(text[:span[0]] + row["new"] + text[span[1]:])
    return True


# ------------------------------------------------------------------------------
# Test runs
# ------------------------------------------------------------------------------
def run_line(tree, folder, line, options):
    """Runs one regression line on the simulator alone and returns its outcome:
    pass, fail, timeout, build or crash."""
    folder.mkdir(parents=True, exist_ok=True)
    regression = folder / "regression.list"
    regression.write_text(line + "\n")
    results = folder / "results.tsv"
    results.unlink(missing_ok=True)
    build = (folder / "build").resolve()
    command = ["make", "-C", str(tree), "test", f"TOOLS_DIR={options.tools_dir}",
               f"REGRESSION={regression.resolve()}", f"BUILD_DIR={build}",
               f"TEST_RESULTS={results.resolve()}", "JOBS=1", "UNIT_TESTS=",
               f"REF_BUILD_DIR={options.reference_dir}", f"TEST_TIMEOUT={options.timeout}"]
    with open(folder / "make.log", "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    if not results.exists():
        return "crash"
    fields = results.read_text().splitlines()[0].split("\t")
    verdict = fields[4]
    if verdict != "fail":
        return verdict

    # The simulator compiles in the run step, so a failure counts only when the
    # test had started and the testbench or an assertion reported it
    build_name, test, seed = line.split()[:3]
    logs = sorted((build / options.simulator / build_name / "logs").glob(f"{test}_{seed}*.log"))
    output = logs[0].read_text(errors="replace") if logs else ""
    started = output.find(f" test {test} seed {seed} ")
    if started < 0:
        return "build" if ERROR_LINE.search(output) else "crash"
    rest = output[started:]
    if f"TEST {test} FAILED" in rest or ERROR_LINE.search(rest):
        return "fail"
    return "crash"


# ------------------------------------------------------------------------------
# Equivalence proofs
# ------------------------------------------------------------------------------
def proof_tops(header, row, tree):
    """The modules a row is proved on: those its header line names, or else
    the module of the row's own file."""
    for line in header:
        match = PROOF.match(line)
        if match and match.group(1) == row["id"]:
            return match.group(2).split()
    path = tree / row["file"]
    found = re.search(r"^module\s+(\w+)", path.read_text(), re.MULTILINE) if path.exists() else None
    return [found.group(1)] if found else []


# Proof harnesses wrap a function of a package, so that a row in a function
# is proved once for every module that calls it
def harnesses(tree):
    return sorted((tree / "dv" / "mutants").glob("*.sv"))


def list_names(path):
    return [name.strip() for name in path.read_text().splitlines()
            if name.strip() and not name.strip().startswith(("#", "//"))]


def black_box(path):
    """The module header of a macro model with an empty body."""
    header = re.search(r"^module\s+\w+\s*\(.*?\);", path.read_text(), re.MULTILINE | re.DOTALL)
    if not header:
        raise SystemExit(f"no module header in {path}")
    return f"(* blackbox *)\n{header.group(0)}\nendmodule\n\n"


def prove_row(original, tree, folder, row, tops, options):
    """Proves the mutant tree equal to the original on the row's build with
    eqy, one run per module. Only runs that end and report success prove."""
    lists = [original / "rtl" / f"{row['build']}.f"]
    macro_lists = [original / name for name in MACRO_LISTS.get(row["build"], [])]
    if not all(path.is_file() for path in lists + macro_lists) or not tops:
        return "not proved"
    names = [name for path in lists for name in list_names(path)]
    macros = [original / name for path in macro_lists for name in list_names(path)]
    for top in tops:
        proof = folder / f"proof_{top}"
        shutil.rmtree(proof, ignore_errors=True)
        proof.mkdir(parents=True)
        stubs = proof / "macro_stubs.sv"
        stubs.write_text("".join(black_box(path) for path in macros))
        sections = []
        for section, root in (("gold", original), ("gate", tree)):
            paths = [root / name for name in names] + harnesses(root) + ([stubs] if macros else [])
            files = " ".join(str(path.resolve()) for path in paths)
            sections.append(f"[{section}]\nread_slang {files} --top {top}\nprep -top {top}\n")
        sections.append("[strategy sat]\nuse sat\ndepth 5\n")
        sections.append("[strategy sby]\nuse sby\ndepth 2\nengine smtbmc yices\n")
        (proof / "equivalence.eqy").write_text("\n".join(sections))
        with open(proof / "eqy.log", "w") as log:
            process = subprocess.Popen(["eqy", "-f", "equivalence.eqy", "-d", "work"], cwd=proof,
                                       stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
            try:
                status = process.wait(timeout=options.proof_timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return "not proved"
        output = (proof / "eqy.log").read_text(errors="replace")
        if status != 0 or "Successfully proved designs equivalent" not in output:
            return "not proved"
    return "proved"


VERDICTS = {
    "fail": "killed",
    "pass": "survived",
    "timeout": "timeout",
    "build": "build error",
    "crash": "no result",
}


def main():
    parser = argparse.ArgumentParser(description="Run mutant rows against their tests.")
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--regression", default="dv/tests/regression.list")
    parser.add_argument("--build-dir", default="build/mutants")
    parser.add_argument("--tools-dir", default=str(Path("../tools").resolve()))
    parser.add_argument("--reference-dir", required=True,
                        help="build folder of the reference models and programs, shared by every row")
    parser.add_argument("--simulator", required=True,
                        help="name of the simulator of make test, which names its build folder")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--proof-timeout", type=int, default=1800)
    parser.add_argument("--ids", nargs="*", default=None)
    options = parser.parse_args()
    options.tools_dir = str(Path(options.tools_dir).resolve())
    started = time.monotonic()

    if not Path(options.regression).is_file():
        print(f"regression list {options.regression} not found")
        return 1
    listed = regression_lines(options.regression)
    header, rows = read_table(options.table)
    build_dir = Path(options.build_dir).resolve()
    problems = []

    # Every run starts from one copy of the tree, so edits made while the rows
    # run do not reach some rows and miss others
    snapshot = build_dir / "tree"
    copy_tree(Path.cwd(), snapshot)

    # Sort the rows
    waived_ids = {match.group(1) for match in map(WAIVER.match, header) if match}
    runnable, waived, equivalent, outcomes = [], [], [], {}
    for row in rows:
        if options.ids is not None and row["id"] not in options.ids:
            continue
        if not line_present(snapshot, row):
            outcomes[row["id"]] = "line gone"
        elif row["test"] == "waived":
            waived.append(row)
            outcomes[row["id"]] = "waived"
            if row["id"] not in waived_ids:
                problems.append(f"row {row['id']} is waived without a reason in the header")
        elif row["test"] == "equivalent":
            equivalent.append(row)
        else:
            line = test_line(row, listed) if row["test"] else None
            if line is None:
                outcomes[row["id"]] = "no test"
            else:
                runnable.append((row, line))
    if len(waived) > MAX_WAIVED:
        problems.append(f"{len(waived)} rows waived, at most {MAX_WAIVED} may be")

    # The unchanged tree must pass every line used, or a kill means nothing
    needed = sorted({line for _, line in runnable})
    baseline_failed = []

    def run_baseline(index, line):
        folder = build_dir / "baseline" / f"line_{index:02}"
        return line, run_line(snapshot, folder, line, options)

    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for line, outcome in pool.map(lambda item: run_baseline(*item), enumerate(needed)):
            print(f"baseline {outcome:8} {line}", flush=True)
            if outcome != "pass":
                baseline_failed.append(line)
    if baseline_failed:
        problems.append(f"{len(baseline_failed)} test lines fail on the unchanged tree, "
                        f"see {build_dir / 'baseline'}")
        runnable = []

    # Mutant rows
    def run_row(row, line):
        folder = build_dir / f"mutant_{int(row['id']):03}"
        tree = folder / "tree"
        copy_tree(snapshot, tree)
        if not apply_row(tree, row):
            return row, line, "line gone", 0.0
        begin = time.monotonic()
        outcome = VERDICTS[run_line(tree, folder, line, options)]
        return row, line, outcome, time.monotonic() - begin

    # Rows marked equivalent carry a proof instead of a test
    def prove(row):
        folder = build_dir / f"mutant_{int(row['id']):03}"
        tree = folder / "tree"
        copy_tree(snapshot, tree)
        if not apply_row(tree, row):
            return row, "line gone", 0.0
        begin = time.monotonic()
        outcome = prove_row(snapshot, tree, folder, row, proof_tops(header, row, tree), options)
        return row, outcome, time.monotonic() - begin

    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(prove, row) for row in equivalent]
        futures += [pool.submit(run_row, row, line) for row, line in runnable]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            if len(result) == 3:
                row, outcome, seconds = result
                line = f"{row['build']} equivalence proof"
            else:
                row, line, outcome, seconds = result
            outcomes[row["id"]] = outcome
            print(f"{row['id']:>3} {outcome:12} {line:40} {seconds:5.0f} s  "
                  f"{row['file']}:{row['line']}", flush=True)

    # Summary
    with open(build_dir / "outcomes.tsv", "w") as table:
        for row in rows:
            if row["id"] in outcomes:
                table.write(f"{row['id']}\t{outcomes[row['id']]}\t{row['build']}\t"
                            f"{row['test']}\t{row['file']}:{row['line']}\n")
    counts = {}
    for row in rows:
        if row["id"] in outcomes:
            counts[outcomes[row["id"]]] = counts.get(outcomes[row["id"]], 0) + 1
            if outcomes[row["id"]] in ("line gone", "no test"):
                print(f"{row['id']:>3} {outcomes[row['id']]:12} {row['test'] or '-':40}"
                      f"          {row['file']}:{row['line']}")

    # Rows that do not build or whose line is gone leave the count, by the
    # table's own rule, and later draws add rows until enough remain
    active = sum(count for outcome, count in counts.items()
                 if outcome not in ("line gone", "build error"))
    for outcome in ("survived", "timeout", "no result", "no test", "not proved"):
        if counts.get(outcome):
            problems.append(f"{counts[outcome]} rows {outcome}")
    if options.ids is None and active < REQUIRED_ROWS:
        problems.append(f"only {active} rows remain, {REQUIRED_ROWS} are needed: "
                        f"draw more with draw.py")
    print(", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    print(f"{time.monotonic() - started:.0f} s")
    for problem in problems:
        print(f"mutants: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
