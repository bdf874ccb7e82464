#!/usr/bin/env python3
# ==============================================================================
# report.py : merge, report and check RTL coverage
# ==============================================================================

import argparse
import fnmatch
import re
import subprocess
import sys
from pathlib import Path

SUMMARY_LINE = re.compile(r"^ {2,4}(\w+)\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)$")
GATED_TYPES = ("line", "branch")


def fail(message):
    print(f"COVERAGE FAILED: {message}")
    return 1


def run(command, log_path=None):
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            stdin=subprocess.DEVNULL, text=True)
    if log_path:
        Path(log_path).write_text(result.stdout)
    if result.returncode != 0:
        print(result.stdout)
        sys.exit(fail(f"{' '.join(command[:2])} exited with status {result.returncode}"))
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
            if not previous.startswith("//") or len(previous) < 8:
                problems.append(f"{path}:{number}: exclusion without a reason above it")
        previous = text
    return problems


def excluded_patterns(path):
    return re.findall(r'^\s*coverage_off\s+-file\s+"([^"]+)"\s*$',
                      Path(path).read_text(), re.MULTILINE)


def design_files(file_lists, rtl_dir):
    files = set()
    for file_list in file_lists:
        for text in Path(file_list).read_text().splitlines():
            text = text.split("//", 1)[0].strip()
            if text.startswith(rtl_dir + "/") and text.endswith(".sv"):
                if re.search(r"^\s*module\b", Path(text).read_text(), re.MULTILINE):
                    files.add(text)
    return files


def data_files(options):
    files = []
    problems = []
    seen = set()
    for row in Path(options.results).read_text().splitlines():
        fields = row.split("\t")
        if len(fields) != 6:
            problems.append(f"unparsed result line: {row!r}")
            continue
        _, build, test, seed, verdict, reason = fields
        folder = Path(options.build_dir) / "verilator" / build
        if (Path(options.unit_dir) / f"{test}.sv").is_file():
            folder = folder / test
        data = folder / "logs" / f"coverage_{seed}.dat"
        if data in seen:
            problems.append(f"{build} {test} {seed}: another line writes {data}")
        seen.add(data)
        if verdict != "pass":
            problems.append(f"{build} {test} {seed}: {verdict} ({reason}), not merged")
        elif not data.is_file():
            problems.append(f"{build} {test} {seed}: no coverage data in {data}")
        else:
            files.append(str(data))
    return files, problems


# ------------------------------------------------------------------------------
# Report parsing
# ------------------------------------------------------------------------------
def parse_report(text):
    sections = {}
    section = None
    name = None
    for line in text.splitlines():
        if not line.strip():
            continue
        if line.startswith("Note: hierarchy report contains collapsed"):
            print(line)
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
        elif section and re.match(r"^  [\w.$\[\]]+$", line):
            name = line.strip()
            sections[section][name] = {}
        else:
            raise ValueError(f"unparsed report line: {line!r}")
    return sections


def source_of(unit, rtl_dir, checker_dir):
    base = unit.split("__", 1)[0]
    for folder in (rtl_dir, checker_dir):
        found = sorted(Path(folder).rglob(f"{base}.sv"))
        if found:
            return str(found[0])
    return None


def percent(covered, total):
    return 100.0 * covered / total if total else 100.0


def cell(covered, total):
    if not total:
        return f"{'-':>17}"
    return f"{covered:5}/{total:<5} {percent(covered, total):5.1f}%"


# ------------------------------------------------------------------------------
# Main
# ------------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Merge and check RTL coverage.")
    parser.add_argument("--results", required=True)
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--unit-dir", default="dv/unit")
    parser.add_argument("--rtl-dir", default="rtl")
    parser.add_argument("--checker-dir", default="dv/checkers")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--file-list", action="append", default=[])
    parser.add_argument("--goal", type=float, default=90.0)
    options = parser.parse_args()
    output = Path(options.build_dir)

    problems = check_exclusions(options.exclusions)
    if not Path(options.results).is_file():
        return fail(f"no test results in {options.results}")
    files, line_problems = data_files(options)
    problems += line_problems
    if not files:
        for problem in problems:
            print(problem)
        return fail("no coverage data to merge")

    # Merge and report
    merged = output / "merged.dat"
    run(["verilator_coverage", "--write", str(merged)] + files, output / "merge.log")
    report = run(["verilator_coverage", "--report", "summary,hier", str(merged)],
                 output / "report.txt")
    run(["verilator_coverage", "--annotate", str(output / "annotated"), "--annotate-all",
         "--annotate-points", "--annotate-min", "1", str(merged)], output / "annotate.log")
    run(["verilator_coverage", "--filter-type", "user", "--annotate-points",
                  "--annotate-all", "--annotate-min", "1", "--annotate",
                  str(output / "cover_points"), str(merged)], output / "cover_points.log")
    try:
        sections = parse_report(report)
    except ValueError as error:
        return fail(str(error))
    for needed in ("Coverage Summary", "Design Unit Coverage Summary"):
        if needed not in sections:
            return fail(f"report has no {needed} section")
    totals = sections["Coverage Summary"]
    for kind in GATED_TYPES:
        if kind not in totals:
            return fail(f"report gives no {kind} total")

    # Per-file table
    per_file = {}
    for unit, counts in sections["Design Unit Coverage Summary"].items():
        source = source_of(unit, options.rtl_dir, options.checker_dir)
        design = {kind: counts[kind] for kind in GATED_TYPES if kind in counts}
        if design and (source is None or not source.startswith(options.rtl_dir + "/")):
            problems.append(f"design unit {unit} counted outside {options.rtl_dir}/")
            continue
        if not design:
            continue
        row = per_file.setdefault(source, {kind: [0, 0] for kind in GATED_TYPES})
        for kind, (covered, total) in design.items():
            row[kind][0] += covered
            row[kind][1] += total

    # A module file that is in a build but never counted must be excluded
    patterns = excluded_patterns(options.exclusions)
    for source in sorted(design_files(options.file_list, options.rtl_dir) - set(per_file)):
        if not any(fnmatch.fnmatch(source, pattern) for pattern in patterns):
            problems.append(f"{source} has no coverage points and no exclusion")

    print(f"{'File':44} {'Lines':>17} {'Branches':>17}")
    for source in sorted(per_file):
        cells = [cell(*per_file[source][kind]) for kind in GATED_TYPES]
        low = any(percent(*per_file[source][kind]) < options.goal for kind in GATED_TYPES)
        print(f"{source:44} {cells[0]} {cells[1]}{'  below goal' if low else ''}")
    cells = [cell(*totals[kind]) for kind in GATED_TYPES]
    print(f"{'Total':44} {cells[0]} {cells[1]}")

    # Cover points
    cover_lines = []
    for annotated in sorted((output / "cover_points").glob("*")):
        cover_lines += [text.strip() for text in annotated.read_text().splitlines()
                        if "point: type=user" in text]
    print(f"\nCover points reported: {len(cover_lines)}")
    for line in sorted(cover_lines, key=lambda text: text.split("hier=")[-1]):
        count, _, rest = line.lstrip("+%").partition("point:")
        print(f"  {int(count):10}  {rest.split('hier=')[-1]}")
    if "user" in totals:
        print(f"Cover points hit: {totals['user'][0]} of {totals['user'][1]}")
    elif cover_lines:
        problems.append("cover points listed but no user total in the report")

    print(f"\nMerged {len(files)} runs, annotated sources in {output / 'annotated'}")
    for kind in GATED_TYPES:
        if percent(*totals[kind]) < options.goal:
            problems.append(f"{kind} coverage {percent(*totals[kind]):.1f}% "
                            f"is below {options.goal:.0f}%")
    for kind in GATED_TYPES:
        if totals[kind][1] == 0:
            problems.append(f"no {kind} coverage points")
    for problem in problems:
        print(problem)
    if problems:
        return fail(f"{len(problems)} problem(s)")
    print("COVERAGE PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
