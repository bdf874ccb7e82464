#!/usr/bin/env python3
# ==============================================================================
# equiv_units.py : eqcheck of a routed netlist, unit by unit
# ==============================================================================

import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

MODULE_START = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+\s|[A-Za-z_][\w$]*)\s*\(")
BOX_NOTE = re.compile(r"^//\s*(\S+):\s*(\S+)\s*#\((.*)\)\s*$")
PARAMETER = re.compile(r"\.(\w+)\(([^()]*)\)")
SIZED_NUMBER = re.compile(r"^\d*'s?([hdbo])([0-9a-fA-F_]+)$")


def plain(name):
    return name.strip().lstrip("\\").strip()


# ------------------------------------------------------------------------------
# Netlist reading
# ------------------------------------------------------------------------------
def read_modules(path):
    """Text of every module definition, by name"""
    modules = {}
    name = None
    lines = []
    for line in path.read_text().splitlines(keepends=True):
        if name is None:
            match = MODULE_START.match(line)
            if match:
                name = plain(match.group(1))
                lines = [line]
            continue
        lines.append(line)
        if line.strip().startswith("endmodule"):
            modules[name] = "".join(lines)
            name = None
    return modules


def instances(text, types):
    """Instance name and type of each instance of the given types"""
    found = {}
    for line in text.splitlines():
        match = INSTANCE.match(line)
        if match and plain(match.group(1)) in types:
            found[plain(match.group(2))] = plain(match.group(1))
    return found


def clocks_of(text, clocks):
    """The clocks that are inputs of a netlist module; a module without one is combinational"""
    return [clock for clock in clocks
            if re.search(r"\binput\b[^;]*\b" + re.escape(clock) + r"\b", text)]


def count_cells(text, names):
    count = 0
    for line in text.splitlines():
        match = INSTANCE.match(line)
        if match and plain(match.group(1)) not in names and plain(match.group(1)) != "module":
            count += 1
    return count


# ------------------------------------------------------------------------------
# Reference boxes
# ------------------------------------------------------------------------------
def read_boxes(path):
    """RTL module and parameters of each box name"""
    boxes = {}
    for line in path.read_text().splitlines():
        match = BOX_NOTE.match(line)
        if match:
            parameters = [(key, value.strip()) for key, value in PARAMETER.findall(match.group(3))]
            boxes[match.group(1)] = (match.group(2), parameters)
        match = MODULE_START.match(line)
        if match and plain(match.group(1)) not in boxes:
            boxes[plain(match.group(1))] = (plain(match.group(1)), [])
    return boxes


def parameter_value(text):
    match = SIZED_NUMBER.match(text)
    if not match:
        return text
    base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(1)]
    return str(int(match.group(2).replace("_", ""), base))


# ------------------------------------------------------------------------------
# Jobs
# ------------------------------------------------------------------------------
def job_file(golden_top, candidate_top, libraries, clocks, budget, threads, hints):
    quoted = ", ".join(f"'{clock}'" for clock in clocks)
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/netlist.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{golden_top}'",
        f"verilog_design2_top: '{candidate_top}'",
        "liberty_files:",
        *[f"  - 'in/{Path(library).name}'" for library in libraries],
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        "control_rule: on",
        *([f"clock: [{quoted}]"] if clocks else []),
        *(["hints: ['in/stages']"] if hints else []),
        f"budget_wall_s: {budget}",
        f"threads: {threads}",
        "report_json: 'equiv.json'",
    ]
    return "\n".join(lines) + "\n"


def reference(options, folder, top, parameters=(), boxes=()):
    command = ["gatesyn", "ref", "--top", top, "--ignore-assertions"]
    for library in options.lib:
        command += ["--lib", library]
    for key, value in parameters:
        command += ["-G", f"{key}={parameter_value(value)}"]
    for box in boxes:
        command += ["--blackbox", box]
    if boxes:
        command.append("--boxes-by-parameters")
    command += ["--findings", str(folder / "in" / "ref.findings"),
                "-o", str(folder / "in" / "ref.v"), "-f", options.file_list]
    result = subprocess.run(command, capture_output=True, text=True)
    (folder / "ref.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0 or not (folder / "in" / "ref.v").is_file():
        raise RuntimeError(f"reference of {top} failed (ref.log in {folder})")
    if not (folder / "in" / "ref.v.boxes").is_file():
        (folder / "in" / "ref.v.boxes").write_text("")


def boxed_job(options, modules, module, rtl_module, parameters, folder, failures):
    """Job folder of one netlist module, with every unit below it a box compared
    at its pins; gives the RTL module and parameters of each unit below it"""
    (folder / "in").mkdir(parents=True, exist_ok=True)
    reference(options, folder, rtl_module, parameters=parameters,
              boxes=[unit for unit in options.unit if unit != rtl_module])
    boxes = read_boxes(folder / "in" / "ref.v.boxes")
    reference_instances = instances((folder / "in" / "ref.v").read_text(), set(boxes))
    netlist_instances = instances(modules[module], set(modules) - {module})

    text = modules[module]
    children = {}
    for instance, child in sorted(netlist_instances.items()):
        if instance not in reference_instances:
            failures.append(f"{module}: instance {instance} ({child}) is no box of the reference")
            continue
        box = reference_instances[instance]
        children.setdefault(child, boxes[box])
        pattern = re.compile(r"^(\s*)\\?" + re.escape(child) + r"(\s+\\?" + re.escape(instance) + r"\s*\()",
                             re.MULTILINE)
        text, replaced = pattern.subn(r"\g<1>" + box + r"\g<2>", text)
        if replaced != 1:
            failures.append(f"{module}: instance {instance} could not be renamed to box {box}")
    for instance, box in reference_instances.items():
        if instance not in netlist_instances:
            failures.append(f"{module}: box {instance} ({box}) has no instance in the netlist")
    (folder / "in" / "netlist.v").write_text(text)
    return children


def run_job(folder):
    start = time.monotonic()
    with open(folder / "equiv.log", "w") as log:
        result = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=folder.resolve(),
                                stdout=log, stderr=subprocess.STDOUT)
    seconds = time.monotonic() - start
    verdict = "no verdict line"
    for line in (folder / "equiv.log").read_text().splitlines():
        if "Verdict" in line:
            verdict = line.strip()
    return result.returncode, verdict, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--unit", action="append", default=[])
    parser.add_argument("--clock", action="append", default=[])
    parser.add_argument("--dir", type=Path, required=True)
    parser.add_argument("--threads", type=int, default=1)
    parser.add_argument("--budget", type=int, default=3600)
    parser.add_argument("--only", action="append", default=[])
    parser.add_argument("--hints", type=Path)
    options = parser.parse_args()

    if not options.netlist.is_file():
        print(f"equiv: {options.netlist} is missing")
        return 1
    modules = read_modules(options.netlist)
    if options.top not in modules:
        print(f"equiv: the netlist has no module {options.top}")
        return 1

    # The top, then each unit, with every unit below it a box
    jobs = []
    failures = []
    pending = [(options.top, options.top, [])]
    done = set()
    while pending:
        module, rtl_module, parameters = pending.pop(0)
        if module in done:
            continue
        done.add(module)
        folder = options.dir / module
        children = boxed_job(options, modules, module, rtl_module, parameters, folder, failures)
        jobs.append((module, folder, rtl_module, module, count_cells(modules[module], set(modules))))
        pending += [(child, *children[child]) for child in sorted(children)]

    for job, folder, golden_top, candidate_top, _ in jobs:
        clocks = clocks_of(modules[candidate_top], options.clock)
        for library in options.lib:
            shutil.copy(library, folder / "in")
        if options.hints:
            shutil.copytree(options.hints, folder / "in" / "stages", dirs_exist_ok=True)
        (folder / "job.yaml").write_text(job_file(golden_top, candidate_top, options.lib,
                                                  clocks, options.budget, options.threads,
                                                  options.hints is not None))

    for failure in failures:
        print(f"equiv: FAIL {failure}")

    rows = []
    for job, folder, golden_top, candidate_top, cells in jobs:
        if options.only and job not in options.only:
            continue
        code, verdict, seconds = run_job(folder)
        rows.append((job, golden_top, cells, code, seconds, verdict))
        print(f"equiv: {job:28s} {cells:8d} cells  exit {code}  {seconds:8.0f} s  {verdict}", flush=True)
        if code != 0:
            failures.append(f"{job} ended with exit {code}")

    with open(options.dir / "summary.rpt", "w") as summary:
        summary.write(f"{'job':28s} {'reference':20s} {'cells':>8s} {'exit':>4s} {'seconds':>8s}\n")
        for job, golden_top, cells, code, seconds, verdict in rows:
            summary.write(f"{job:28s} {golden_top:20s} {cells:8d} {code:4d} {seconds:8.0f}\n")
        for failure in failures:
            summary.write(f"FAIL {failure}\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
