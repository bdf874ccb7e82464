#!/usr/bin/env python3
# ==============================================================================
# report.py : merge, report and check RTL coverage per build
# ==============================================================================

import argparse
import fnmatch
import re
import subprocess
import sys
from pathlib import Path

SUMMARY_LINE = re.compile(r"^ {2,4}(\w+)\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)$")
DATA_LINE = re.compile(r"^C '(.*)' (\d+)$")
GATED_TYPES = ("line", "branch")


class Failure(Exception):
    pass


def run(command, log_path):
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            stdin=subprocess.DEVNULL, text=True)
    Path(log_path).write_text(result.stdout)
    if result.returncode != 0:
        print(result.stdout)
        raise Failure(f"{' '.join(command[:2])} exited with status {result.returncode}")
    return result.stdout


# ------------------------------------------------------------------------------
# Inputs
# ------------------------------------------------------------------------------
def check_exclusions(path):
    problems = []
    previous = ""
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if text.startswith(("coverage_off", "coverage_block_off")):
            reason = previous[2:].strip() if previous.startswith("//") else ""
            if len(reason.split()) < 3:
                problems.append(f"{path}:{number}: exclusion without a reason above it")
        previous = text
    return problems


def excluded_patterns(path):
    return re.findall(r'^\s*coverage_off\s+-file\s+"([^"]+)"\s*$',
                      Path(path).read_text(), re.MULTILINE)


def design_files(file_list, rtl_dir):
    files = set()
    for text in Path(file_list).read_text().splitlines():
        text = text.split("//", 1)[0].strip()
        if text.startswith(rtl_dir + "/") and text.endswith(".sv"):
            if re.search(r"^\s*module\b", Path(text).read_text(), re.MULTILINE):
                files.add(text)
    return files


def data_files(options, builds):
    """Coverage data of each build, split into top-level and unit testbench runs."""
    runs = {build: {"top": [], "unit": {}} for build in builds}
    problems = []
    seen = set()
    for row in Path(options.results).read_text().splitlines():
        fields = row.split("\t")
        if len(fields) != 6:
            problems.append(f"unparsed result line: {row!r}")
            continue
        _, build, test, seed, verdict, reason = fields
        if build not in runs:
            problems.append(f"{build} {test} {seed}: build has no file list")
            continue
        folder = Path(options.build_dir) / "verilator" / build
        unit = (Path(options.unit_dir) / f"{test}.sv").is_file()
        if unit:
            folder = folder / test
        data = folder / "logs" / f"coverage_{seed}.dat"
        if data in seen:
            problems.append(f"{build} {test} {seed}: another line writes {data}")
        seen.add(data)
        if verdict != "pass":
            problems.append(f"{build} {test} {seed}: {verdict} ({reason}), not merged")
        elif not data.is_file():
            problems.append(f"{build} {test} {seed}: no coverage data in {data}")
        elif unit:
            runs[build]["unit"].setdefault(test, []).append(str(data))
        else:
            runs[build]["top"].append(str(data))
    return runs, problems


# ------------------------------------------------------------------------------
# Report parsing
# ------------------------------------------------------------------------------
def parse_report(text):
    sections = {}
    section = None
    name = None
    for line in text.splitlines():
        if not line.strip() or line.startswith("Note: hierarchy report contains collapsed"):
            continue
        if not line.startswith(" ") and line.endswith(":"):
            section = line[:-1]
            sections[section] = {}
            name = None
            continue
        match = SUMMARY_LINE.match(line)
        if section == "Coverage Summary" and match and line.startswith("  ") \
                and not line.startswith("   "):
            sections[section][match[1]] = (int(match[3]), int(match[4]))
        elif section and match and line.startswith("    ") and name:
            sections[section][name][match[1]] = (int(match[3]), int(match[4]))
        elif section and re.match(r"^  \S+$", line):
            name = line.strip()
            sections[section][name] = {}
        else:
            raise Failure(f"unparsed report line: {line!r}")
    for needed in ("Coverage Summary", "Design Unit Coverage Summary"):
        if needed not in sections:
            raise Failure(f"report has no {needed} section")
    for kind in GATED_TYPES:
        if kind not in sections["Coverage Summary"]:
            raise Failure(f"report gives no {kind} total")
    return sections


def read_points(path):
    """User coverage points of a merged data file, keyed by hierarchy and name."""
    points = {}
    for line in Path(path).read_text(errors="replace").splitlines():
        match = DATA_LINE.match(line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match[1].split("\x01")[1:]
                      if "\x02" in item)
        if fields.get("t") != "user":
            continue
        key = (fields.get("h", "?"), fields.get("o", "?"))
        points[key] = points.get(key, 0) + int(match[2])
    return points


def source_of(unit, rtl_dir, checker_dir):
    base = unit.split("__", 1)[0]
    for folder in (rtl_dir, checker_dir):
        found = sorted(Path(folder).rglob(f"{base}.sv"))
        if found:
            return str(found[0])
    return None


def per_file(sections, options, problems, build):
    files = {}
    for unit, counts in sections["Design Unit Coverage Summary"].items():
        design = {kind: counts[kind] for kind in GATED_TYPES if kind in counts}
        if not design:
            continue
        source = source_of(unit, options.rtl_dir, options.checker_dir)
        if source is None or not source.startswith(options.rtl_dir + "/"):
            problems.append(f"{build}: design unit {unit} counted outside {options.rtl_dir}/")
            continue
        row = files.setdefault(source, {kind: [0, 0] for kind in GATED_TYPES})
        for kind, (covered, total) in design.items():
            row[kind][0] += covered
            row[kind][1] += total
    return files


def percent(covered, total):
    return 100.0 * covered / total if total else 100.0


def cell(counts):
    covered, total = counts
    if not total:
        return f"{'-':>18}"
    return f"{covered:5}/{total:<5} {percent(covered, total):5.1f} %"


# ------------------------------------------------------------------------------
# One build
# ------------------------------------------------------------------------------
def merge_and_report(files, output, label):
    merged = output / f"merged_{label}.dat"
    run(["verilator_coverage", "--write", str(merged)] + files, output / f"merge_{label}.log")
    report = run(["verilator_coverage", "--report", "summary,hier", str(merged)],
                 output / f"report_{label}.txt")
    return merged, parse_report(report)


def check_build(build, file_list, runs, options, problems):
    output = Path(options.output)
    print(f"\n== Build {build} ==")
    top_runs = runs["top"]
    unit_runs = runs["unit"]
    if not top_runs:
        problems.append(f"{build}: no top-level coverage data to merge")
        return {}

    merged_top, top = merge_and_report(top_runs, output, f"{build}_top")
    annotated = output / "annotated" / build
    annotated.mkdir(parents=True, exist_ok=True)
    run(["verilator_coverage", "--annotate", str(annotated), "--annotate-all",
         "--annotate-points", "--annotate-min", "1", str(merged_top)],
        output / f"annotate_{build}.log")
    top_files = per_file(top, options, problems, build)

    # Unit testbenches are shown beside the top level but not counted, because
    # their points sit in another hierarchy and a merge adds them rather than
    # joining them with the top-level points.
    unit_files = {}
    helpers = {}
    for test, files in sorted(unit_runs.items()):
        _, alone = merge_and_report(files, output, f"{build}_{test}")
        for source, counts in per_file(alone, options, problems, build).items():
            helpers.setdefault(source, []).append(test)
            row = unit_files.setdefault(source, {kind: [0, 0] for kind in GATED_TYPES})
            for kind in GATED_TYPES:
                row[kind][0] += counts[kind][0]
                row[kind][1] += counts[kind][1]

    patterns = excluded_patterns(options.exclusions)
    for source in sorted(design_files(file_list, options.rtl_dir) - set(top_files)):
        if not any(fnmatch.fnmatch(source, pattern) for pattern in patterns):
            problems.append(f"{build}: {source} has no coverage points and no exclusion")

    print(f"{len(top_runs)} top-level runs merged and gated, "
          f"{sum(len(files) for files in unit_runs.values())} unit testbench runs shown apart")
    print(f"{'Unit':22} {'Lines':>18} {'Branches':>18}   {'Unit tb lines':>18} "
          f"{'Unit tb branches':>18}   Unit testbenches")
    empty = {kind: [0, 0] for kind in GATED_TYPES}
    for source in sorted(top_files, key=lambda source: Path(source).stem):
        counts = top_files[source]
        apart = unit_files.get(source, empty)
        low = [kind for kind in GATED_TYPES if percent(*counts[kind]) < options.goal]
        names = ", ".join(helpers.get(source, [])) or "none"
        print(f"{Path(source).stem:22} {cell(counts['line'])} {cell(counts['branch'])}   "
              f"{cell(apart['line'])} {cell(apart['branch'])}   {names}"
              f"{'   below goal' if low else ''}")
        for kind in low:
            problems.append(f"{build}: {Path(source).stem} {kind} coverage "
                            f"{percent(*counts[kind]):.1f} % is below {options.goal:.0f} %")
    totals = top["Coverage Summary"]
    print(f"{'Total':22} {cell(totals['line'])} {cell(totals['branch'])}")
    for kind in GATED_TYPES:
        if totals[kind][1] == 0:
            problems.append(f"{build}: no {kind} coverage points")
        elif percent(*totals[kind]) < options.goal:
            problems.append(f"{build}: {kind} coverage {percent(*totals[kind]):.1f} % "
                            f"is below {options.goal:.0f} %")
    return read_points(merged_top)


# ------------------------------------------------------------------------------
# Cover points
# ------------------------------------------------------------------------------
def check_points(points, builds, options, problems):
    names = sorted({key for build in builds for key in points[build]},
                   key=lambda key: (options.plan_instance not in key[0], key[0], key[1]))
    print(f"\n== Cover points ==")
    print(f"{'Point':60} " + " ".join(f"{build:>10}" for build in builds))
    plan_seen = False
    for hierarchy, name in names:
        plan = hierarchy.split(".")[-1] == options.plan_instance or \
            f".{options.plan_instance}." in f".{hierarchy}."
        plan_seen |= plan
        label = hierarchy.split(".", 1)[-1].replace("__DOT__", ".")
        cells = []
        for build in builds:
            count = points[build].get((hierarchy, name))
            if count is None:
                cells.append(f"{'n/a':>10}")
            elif count == 0:
                cells.append(f"{'MISSED':>10}")
                if plan:
                    problems.append(f"{build}: cover point {label} missed")
            else:
                cells.append(f"{count:10}")
        print(f"{label:60} " + " ".join(cells))
    if not plan_seen:
        problems.append(f"no cover point of {options.plan_instance} in the coverage data")
    print("n/a: the point does not exist in that build. Points outside "
          f"{options.plan_instance} are listed but not gated.")


# ------------------------------------------------------------------------------
# Main
# ------------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Merge and check RTL coverage per build.")
    parser.add_argument("--results", required=True)
    parser.add_argument("--build-dir", required=True,
                        help="folder of the simulator builds and their data")
    parser.add_argument("--output", default=None,
                        help="folder of the merged data and reports")
    parser.add_argument("--unit-dir", default="dv/unit")
    parser.add_argument("--rtl-dir", default="rtl")
    parser.add_argument("--checker-dir", default="dv/checkers")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--file-list", action="append", default=[],
                        help="BUILD=FILE, one for each build")
    parser.add_argument("--plan-instance", default="u_cover_points")
    parser.add_argument("--goal", type=float, default=90.0)
    options = parser.parse_args()
    if options.output is None:
        options.output = options.build_dir

    file_lists = dict(item.split("=", 1) for item in options.file_list)
    builds = list(file_lists)
    problems = check_exclusions(options.exclusions)
    if not builds:
        problems.append("no build file list given")
    if not Path(options.results).is_file():
        problems.append(f"no test results in {options.results}")
        builds = []
    try:
        runs, line_problems = data_files(options, builds) if builds else ({}, [])
        problems += line_problems
        points = {build: check_build(build, file_lists[build], runs[build], options, problems)
                  for build in builds}
        if builds:
            check_points(points, builds, options, problems)
    except Failure as error:
        problems.append(str(error))

    print()
    for problem in problems:
        print(problem)
    if problems:
        print(f"COVERAGE FAILED: {len(problems)} problem(s)")
        return 1
    print("COVERAGE PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
