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
def check_exclusions(path, rtl_dir):
    """Each directive needs a reason in the comment block above it, and an
    exclusion by line also a comment "source: TEXT" that the first excluded
    line must still hold, so that an edit that moves the line fails here."""
    if not Path(path).is_file():
        return [f"no exclusions file {path}"]
    problems = []
    comments = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if text.startswith("//"):
            comments.append(text[2:].strip())
            continue
        if text.startswith(("coverage_off", "coverage_block_off")):
            source = [comment[len("source:"):].strip() for comment in comments
                      if comment.startswith("source:")]
            reason = " ".join(comment for comment in comments
                              if not comment.startswith("source:"))
            if len(reason.split()) < 3:
                problems.append(f"{path}:{number}: exclusion without a reason above it")
            lines = re.match(r'^coverage_off\s+-file\s+"([^"]+)"\s+-lines\s+(\d+)', text)
            if lines:
                problems += check_source_line(path, number, lines[1], int(lines[2]), source,
                                              rtl_dir)
        comments = []
    return problems


def check_source_line(path, number, pattern, line, source, rtl_dir):
    where = f"{path}:{number}"
    if len(source) != 1 or not source[0]:
        return [f"{where}: exclusion by line without one \"source:\" comment"]
    files = [name for name in sorted(Path(rtl_dir).rglob("*.sv"))
             if fnmatch.fnmatch(str(name), pattern)]
    if len(files) != 1:
        return [f"{where}: {pattern} names {len(files)} design files"]
    text = files[0].read_text().splitlines()
    found = text[line - 1].strip() if line <= len(text) else ""
    if found != source[0]:
        return [f"{where}: {files[0].name} line {line} holds {found!r}, "
                f"not {source[0]!r}"]
    return []


def read_known_misses(path):
    """Figures below the goal after closing attempts, keyed by unit, build and metric."""
    misses = {}
    problems = []
    if not Path(path).is_file():
        return misses, [f"no known-misses file {path}"]
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split(None, 4)
        if len(fields) < 5 or fields[2] not in GATED_TYPES:
            problems.append(f"{path}:{number}: expected <unit> <build> <line|branch> "
                            f"<best figure> <reason>")
            continue
        try:
            best = float(fields[3])
        except ValueError:
            problems.append(f"{path}:{number}: best figure {fields[3]!r} is not a number")
            continue
        if len(fields[4].split()) < 3:
            problems.append(f"{path}:{number}: known miss without a reason")
            continue
        misses[(fields[0], fields[1], fields[2])] = (best, fields[4])
    return misses, problems


def excluded_patterns(paths):
    return [pattern for path in paths
            for pattern in re.findall(r'^\s*coverage_off\s+-file\s+"([^"]+)"\s*$',
                                      Path(path).read_text(), re.MULTILINE)]


def design_files(file_list, rtl_dir):
    files = set()
    for text in Path(file_list).read_text().splitlines():
        text = text.split("//", 1)[0].strip()
        if text.startswith(rtl_dir + "/") and text.endswith(".sv"):
            if re.search(r"^\s*module\b", Path(text).read_text(), re.MULTILINE):
                files.add(text)
    return files


def data_files(options, builds):
    """Coverage data of each build, one file per regression line."""
    runs = {build: [] for build in builds}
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
        data = (Path(options.build_dir) / "verilator" / build / "logs" /
                f"coverage_{test}_{seed}.dat")
        if data in seen:
            problems.append(f"{build} {test} {seed}: another line writes {data}")
        seen.add(data)
        if verdict != "pass":
            problems.append(f"{build} {test} {seed}: {verdict} ({reason}), not merged")
        elif not data.is_file():
            problems.append(f"{build} {test} {seed}: no coverage data in {data}")
        else:
            runs[build].append(str(data))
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


def check_build(build, file_list, runs, options, problems, misses):
    output = Path(options.output)
    print(f"\n== Build {build} ==")
    if not runs:
        problems.append(f"{build}: no coverage data to merge")
        return {}

    merged, top = merge_and_report(runs, output, build)
    annotated = output / "annotated" / build
    annotated.mkdir(parents=True, exist_ok=True)
    run(["verilator_coverage", "--annotate", str(annotated), "--annotate-all",
         "--annotate-points", "--annotate-min", "1", str(merged)],
        output / f"annotate_{build}.log")
    files = per_file(top, options, problems, build)

    exclusion_files = [options.exclusions] + \
        ([options.build_exclusions[build]] if build in options.build_exclusions else [])
    patterns = excluded_patterns(exclusion_files)
    for source in sorted(design_files(file_list, options.rtl_dir) - set(files)):
        if not any(fnmatch.fnmatch(source, pattern) for pattern in patterns):
            problems.append(f"{build}: {source} has no coverage points and no exclusion")

    print(f"{len(runs)} runs merged")
    print(f"{'Unit':24} {'Lines':>18} {'Branches':>18}")
    for source in sorted(files, key=lambda source: Path(source).stem):
        counts = files[source]
        unit = Path(source).stem
        options.units_seen.add((unit, build))
        low = [kind for kind in GATED_TYPES if percent(*counts[kind]) < options.goal]
        known = [kind for kind in low if (unit, build, kind) in options.known_misses]
        note = "   known miss" if low and len(known) == len(low) else \
            "   below goal" if low else ""
        print(f"{unit:24} {cell(counts['line'])} {cell(counts['branch'])}{note}")
        for kind in GATED_TYPES:
            figure = percent(*counts[kind])
            entry = options.known_misses.get((unit, build, kind))
            if kind in known:
                best, reason = entry
                misses.append(f"MISS {build}: {unit} {kind} coverage {figure:.1f} % is below "
                              f"{options.goal:.0f} % (best {best:.1f} %): {reason}")
                if figure < best - 0.05:
                    problems.append(f"{build}: {unit} {kind} coverage {figure:.1f} % fell "
                                    f"below its known best of {best:.1f} %")
            elif kind in low:
                problems.append(f"{build}: {unit} {kind} coverage "
                                f"{figure:.1f} % is below {options.goal:.0f} %")
            elif entry is not None:
                misses.append(f"NOTE {build}: {unit} {kind} coverage {figure:.1f} % meets "
                              f"the goal, so its known-miss line can go")
    totals = top["Coverage Summary"]
    print(f"{'Total':24} {cell(totals['line'])} {cell(totals['branch'])}")
    for kind in GATED_TYPES:
        if totals[kind][1] == 0:
            problems.append(f"{build}: no {kind} coverage points")
    return read_points(merged)


# ------------------------------------------------------------------------------
# Cover points
# ------------------------------------------------------------------------------
def meant_for(name, build, builds):
    """A point whose label ends in _BUILD belongs to that build only."""
    for other in builds:
        if name.endswith(f"_{other}"):
            return other == build
    return True


def check_points(points, builds, options, problems):
    names = sorted({key for build in builds for key in points[build]},
                   key=lambda key: (options.plan_instance not in key[0], key[0], key[1]))
    print(f"\n== Cover points ==")
    print(f"{'Point':70} " + " ".join(f"{build:>10}" for build in builds))
    plan_seen = {build: 0 for build in builds}
    for hierarchy, name in names:
        plan = hierarchy.split(".")[-1] == options.plan_instance or \
            f".{options.plan_instance}." in f".{hierarchy}."
        label = hierarchy.split(".", 1)[-1].replace("__DOT__", ".").replace(
            "__BRA__", "[").replace("__KET__", "]")
        if not label.endswith(name):
            label = f"{label}.{name}"
        cells = []
        for build in builds:
            count = points[build].get((hierarchy, name))
            own = meant_for(label, build, builds)
            if count is None:
                cells.append(f"{'n/a':>10}")
                continue
            if plan:
                plan_seen[build] += 1
            if count == 0 and not own:
                cells.append(f"{'other':>10}")
            elif count == 0:
                cells.append(f"{'MISSED':>10}")
                if plan:
                    problems.append(f"{build}: cover point {label} missed")
            else:
                cells.append(f"{count:10}")
        print(f"{label:70} " + " ".join(cells))
    for build in builds:
        if not plan_seen[build]:
            problems.append(f"{build}: no cover point of an instance named "
                            f"{options.plan_instance} in the coverage data")
    print("n/a: the point does not exist in that build. other: a point labelled for "
          f"another build. Points outside {options.plan_instance} are listed but not gated.")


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
    parser.add_argument("--rtl-dir", default="rtl")
    parser.add_argument("--checker-dir", default="dv/checkers")
    parser.add_argument("--exclusions", required=True,
                        help="exclusions of every build")
    parser.add_argument("--build-exclusions", action="append", default=[],
                        help="BUILD=FILE, exclusions of one build")
    parser.add_argument("--file-list", action="append", default=[],
                        help="BUILD=FILE, one for each build")
    parser.add_argument("--known-misses", required=True,
                        help="unit, build, metric, best figure and reason of each miss")
    parser.add_argument("--plan-instance", default="u_cover_points")
    parser.add_argument("--goal", type=float, default=90.0)
    options = parser.parse_args()
    if options.output is None:
        options.output = options.build_dir

    file_lists = dict(item.split("=", 1) for item in options.file_list)
    builds = list(file_lists)
    options.build_exclusions = dict(item.split("=", 1) for item in options.build_exclusions)
    problems = []
    for path in [options.exclusions] + list(options.build_exclusions.values()):
        problems += check_exclusions(path, options.rtl_dir)
    options.known_misses, miss_problems = read_known_misses(options.known_misses)
    problems += miss_problems
    misses = []
    if not builds:
        problems.append("no build file list given")
    if not Path(options.results).is_file():
        problems.append(f"no test results in {options.results}")
        builds = []
    try:
        runs, line_problems = data_files(options, builds) if builds else ({}, [])
        problems += line_problems
        options.units_seen = set()
        points = {build: check_build(build, file_lists[build], runs[build], options,
                                     problems, misses)
                  for build in builds}
        for unit, build, kind in sorted(options.known_misses):
            if (unit, build) not in options.units_seen:
                problems.append(f"known miss {unit} {build} {kind} names no unit of the report")
        if builds:
            check_points(points, builds, options, problems)
    except Failure as error:
        problems.append(str(error))

    print()
    for miss in misses:
        print(miss)
    for problem in problems:
        print(problem)
    if problems:
        print(f"COVERAGE FAILED: {len(problems)} problem(s)")
        return 1
    print("COVERAGE PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
