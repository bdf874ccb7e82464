#!/usr/bin/env python3
# ==============================================================================
# run.py : run mutant rows against their tests
# ==============================================================================

import argparse
import concurrent.futures
import csv
import shutil
import subprocess
import sys
from pathlib import Path

TREE = ["Makefile", "rtl", "dv", "formal", "sw"]
MAX_WAIVED = 2
REQUIRED_ROWS = 30
TOOLS_DIR = Path.cwd().parent / "tools"
PROOF_TARGET = "mutant-proofs"


def read_table(path):
    lines = [line for line in Path(path).read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines))


def regression_lines(path):
    lines = []
    for text in Path(path).read_text().splitlines():
        text = text.split("#", 1)[0].strip()
        if text:
            lines.append(text)
    return lines


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    for name in TREE:
        source = Path(name)
        if source.is_dir():
            shutil.copytree(source, destination / name,
                            ignore=shutil.ignore_patterns("__pycache__"))
        elif source.exists():
            shutil.copy2(source, destination / name)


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

    The old code is looked up with white space folded, so alignment or a
    statement that the formatter wrapped differently does not lose a row.
    Of several places, the one nearest the row's line number is taken."""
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
        return "line gone"
    text = path.read_text()
    span = find_place(text, row)
    if span is None:
        return "line gone"
    path.write_text(text[:span[0]] + row["new"] + text[span[1]:])
    return None


def run_tests(tree, folder, lines, options, jobs=1):
    folder.mkdir(parents=True, exist_ok=True)
    regression = folder / "regression.list"
    regression.write_text("\n".join(lines) + "\n")
    results = folder / "results.tsv"
    results.unlink(missing_ok=True)
    # The copy holds the block only, so it takes the shared tool includes from
    # the repository
    command = ["make", "-C", str(tree), "test", f"TOOLS_DIR={TOOLS_DIR}",
               f"REGRESSION={regression.resolve()}",
               f"BUILD_DIR={(folder / 'build').resolve()}", f"TEST_RESULTS={results.resolve()}",
               "VERILATOR_LINES=none", f"JOBS={jobs}", "PROGRAMS=", "FORMAL_SIM_SEEDS=", f"TEST_TIMEOUT={options.timeout}"]
    with open(folder / "make.log", "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    if not results.exists():
        return ["build"]
    return [fields.split("\t")[4] for fields in results.read_text().splitlines()]


def verdict(outcomes):
    if "build" in outcomes:
        return "build error"
    if "fail" in outcomes:
        return "killed"
    if "timeout" in outcomes:
        return "timeout"
    return "survived"


def main():
    parser = argparse.ArgumentParser(description="Run mutant rows against their tests.")
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--regression", default="dv/tests/regression.list")
    parser.add_argument("--build-dir", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--ids", nargs="*", default=None)
    options = parser.parse_args()

    if not Path(options.regression).is_file():
        sys.exit(f"regression list {options.regression} not found")
    listed = regression_lines(options.regression)
    build_dir = Path(options.build_dir)

    # Rows whose test is in the regression list run, the others wait for it.
    # A waived row names "waived" as its test and carries its reason in the
    # table header; at most two may be waived. A row that names the proof
    # target is proved equal to the design instead of running a test.
    runnable, waiting, waived, gone, proofs = [], [], [], [], []
    for row in read_table(options.table):
        if options.ids is not None and row["id"] not in options.ids:
            continue
        if row["test"] in ("waived", PROOF_TARGET):
            if not line_present(Path.cwd(), row):
                gone.append(row)
            elif row["test"] == "waived":
                waived.append(row)
            else:
                proofs.append(row)
            continue
        lines = [line for line in listed if row["test"] and line.split()[1] == row["test"]]
        (runnable if lines else waiting).append((row, lines))
    if len(waived) > MAX_WAIVED:
        sys.exit(f"{len(waived)} rows waived, at most {MAX_WAIVED} may be")
    if not runnable and not proofs:
        print(f"no mutant row has a test in the regression list ({len(waiting)} waiting)")
        print("0 killed, 0 survived")
        return 1

    # The proof target proves every row that names it, each on a mutated copy
    # of its files, and passes only when every proof ends in success
    proved = 0
    if proofs:
        folder = build_dir / "proofs"
        folder.mkdir(parents=True, exist_ok=True)
        with open(folder / "make.log", "w") as log:
            status = subprocess.run(["make", PROOF_TARGET, f"BUILD_DIR={folder.resolve()}"],
                                    stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL).returncode
        output = (folder / "make.log").read_text(errors="replace")
        passes = output.count("successful proof")
        outcome = "proved" if status == 0 and passes >= len(proofs) else "not proved"
        proved = len(proofs) if outcome == "proved" else 0
        for row in proofs:
            print(f"{row['id']:>3} {outcome:12} {PROOF_TARGET:24} {row['file']}:{row['line']}",
                  flush=True)

    # The unchanged tree must pass every test used, or a kill means nothing
    needed = sorted({line for _, lines in runnable for line in lines})
    baseline = run_tests(Path.cwd(), build_dir / "baseline", needed, options,
                         options.jobs) if needed else []
    if any(outcome != "pass" for outcome in baseline):
        print(f"baseline fails, see {build_dir / 'baseline'}")
        print("0 killed, 0 survived")
        return 1

    def run_row(row, lines):
        folder = build_dir / f"mutant_{int(row['id']):03}"
        tree = folder / "tree"
        copy_tree(tree)
        problem = apply_row(tree, row)
        if problem:
            return row, problem
        return row, verdict(run_tests(tree, folder, lines, options))

    counts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run_row, row, lines) for row, lines in runnable]
        for future in concurrent.futures.as_completed(futures):
            row, result = future.result()
            counts[result] = counts.get(result, 0) + 1
            print(f"{row['id']:>3} {result:12} {row['test']:24} {row['file']}:{row['line']}",
                  flush=True)
    for row in waived:
        print(f"{row['id']:>3} {'waived':12} {'-':24} {row['file']}:{row['line']}")
    for row in gone:
        print(f"{row['id']:>3} {'line gone':12} {'-':24} {row['file']}:{row['line']}")
    for row, _ in waiting:
        print(f"{row['id']:>3} {'waiting':12} {row['test'] or '-':24} {row['file']}:{row['line']}")

    # A row whose line is gone or that does not build leaves the count by the
    # table's own rule; later draws add rows until enough remain.
    killed = counts.get("killed", 0)
    left = counts.get("line gone", 0) + counts.get("build error", 0) + len(gone)
    survived = len(runnable) - killed - (left - len(gone))
    unproved = len(proofs) - proved
    active = killed + survived + len(waived) + len(proofs)
    print(f"{killed} killed, {proved} proved, {survived} survived, {unproved} not proved, "
          f"{len(waived)} waived, {left} left the table")
    if options.ids is None and active < REQUIRED_ROWS:
        print(f"only {active} rows remain, {REQUIRED_ROWS} are needed: draw more with draw.py")
        return 1
    return 0 if survived == 0 and unproved == 0 and not waiting else 1


if __name__ == "__main__":
    sys.exit(main())
