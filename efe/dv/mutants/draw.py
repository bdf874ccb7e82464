#!/usr/bin/env python3
# ==============================================================================
# draw.py : draw mutant lines and faults
# ==============================================================================

import argparse
import csv
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

UNITS = [
    "rtl/predict",
    "rtl/btb",
    "rtl/direction",
    "rtl/target",
    "rtl/train",
    "rtl/ftq",
    "rtl/fetch",
    "rtl/decode",
    "rtl/uop_cache",
    "rtl/uop_queue",
    "rtl/csr",
]

SEED = "eindhoven-fe mutants"
RANDOM_SOURCE_BYTES = 1 << 16
HEADER = [
    "# " + "=" * 78,
    "# mutants.csv : one-line RTL faults and their tests",
    "# " + "=" * 78,
    "# Deliberate test bugs, one line each. A row is applied to a copy of the tree",
    "# in the build folder and is never a switch in the product. Rows are only",
    "# added. A row runs its test on the simulator in its own build, for its own",
    "# cycle count where one is given and otherwise the regression line's.",
    "# draw.py writes random_source.bin from a fixed seed when it is missing.",
    "# A waiver is a header line of the form: Waived row N: reason.",
    "# A row marked equivalent is proved equal to the design by eqy on its build",
    "# instead of running a test, on the modules of a header line of the form",
    "# \"Proof of row N: modules\", or else on the module of its file.",
]
COLUMNS = ["id", "file", "line", "old", "new", "build", "test", "cycles"]
DEFAULT_BUILD = "large"

SKIP = re.compile(
    r"^\s*(//|module\b|endmodule|import\b|input\b|output\b|logic\b|localparam\b|parameter\b|"
    r"typedef\b|genvar\b|\w+_[te]\s|for\b|function\b|endfunction|return\b|begin\b|end\b|else\s*(begin)?$|"
    r"always|assert|\$|`)"
)
GENERATE = re.compile(r"begin\s*:\s*g_|\bunused")
RESET = re.compile(r"\bif\s*\(\s*!\s*rst_ni\s*\)")
RESET_END = re.compile(r"^\s*end\s+else\b")
LITERAL = re.compile(r"^(\d*'[sS]?[bBdDhH]?[0-9a-fA-F_xXzZ]+|\d+)$")
CONTROL = re.compile(r"\bif\s*\(|\?|==|!=|&&|\|\|")


# ------------------------------------------------------------------------------
# Fault operators
# ------------------------------------------------------------------------------
def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def invert_condition(code):
    found = re.search(r"\bif\s*\(", code)
    if not found:
        return None
    start = found.end() - 1
    end = matching_paren(code, start)
    if end is None:
        return None
    return code[:start] + "(!" + code[start:end + 1] + ")" + code[end + 1:]


def swap_equality(code):
    found = re.search(r"==|!=", code)
    if not found:
        return None
    other = "!=" if found.group() == "==" else "=="
    return code[:found.start()] + other + code[found.end():]


def swap_less(code):
    if re.search(r"\bif\s*\(|\?", code) is None:
        return None
    found = re.search(r"(?<![<>=!])(<=|<|>=|>)(?![<>=])", code)
    if not found or (found.group() == "<=" and re.match(r"\s*[\w.\[\]]+\s*<=", code)):
        return None
    other = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[found.group()]
    return code[:found.start()] + other + code[found.end():]


def drop_enable(code):
    found = re.search(r"\s*(&&|&)\s*[!~]?[\w.]+(\[[^\]]*\])?(?=\s*[);])", code)
    if not found:
        return None
    return code[:found.start()] + code[found.end():]


def constant(code, value):
    found = re.match(r"(\s*(assign\s+)?[\w.\[\]: +\-]+?\s*(<=|=)\s*)(.+);(\s*)$", code)
    # State registers are enums, which take no plain constant
    if not found or LITERAL.match(found.group(4).strip()) or "state" in found.group(1) or \
            re.fullmatch(r"[A-Z][A-Z0-9_]*", found.group(4).strip()):
        return None
    return found.group(1) + value + ";" + found.group(5)


def plus_minus(code):
    # Leave the widths of casts alone
    for found in re.finditer(r" ([+-]) ", code):
        rest = code[found.end():]
        close = rest.find(")")
        if close < 0 or not rest[close + 1:].startswith("'"):
            break
    else:
        return None
    other = "-" if found.group(1) == "+" else "+"
    return code[:found.start()] + f" {other} " + code[found.end():]


def off_by_one(code):
    found = re.search(r"\[([A-Za-z_][\w.]*)\]", code)
    if not found:
        return None
    return code[:found.start()] + f"[{found.group(1)} + 1]" + code[found.end():]


CONTROL_OPERATORS = [
    ("invert a condition", invert_condition),
    ("swap == and !=", swap_equality),
    ("swap < and <=", swap_less),
    ("drop an enable term", drop_enable),
]
DATA_OPERATORS = [
    ("constant 0", lambda code: constant(code, "'0")),
    ("constant 1", lambda code: constant(code, "'1")),
    ("swap + and -", plus_minus),
    ("off by one", off_by_one),
]


def faults(code, operators):
    results = []
    for name, operator in operators:
        new = operator(code)
        if new is not None and new != code:
            results.append((name, new))
    return results


# ------------------------------------------------------------------------------
# Drawing
# ------------------------------------------------------------------------------
def random_source(path):
    if not path.exists():
        blocks = []
        counter = 0
        while sum(len(block) for block in blocks) < RANDOM_SOURCE_BYTES:
            blocks.append(hashlib.sha256(f"{SEED} {counter}".encode()).digest())
            counter += 1
        path.write_bytes(b"".join(blocks)[:RANDOM_SOURCE_BYTES])
    return path


def candidates(root, units, taken):
    control, data = [], []
    for unit in units:
        for path in sorted((root / unit).glob("*.sv")):
            relative = path.relative_to(root).as_posix()
            in_reset = False
            for number, text in enumerate(path.read_text().splitlines(), 1):
                code = text.split("//", 1)[0].rstrip()

                # Reset values, elaboration choices and unused bits are left alone
                if RESET.search(code):
                    in_reset = True
                    continue
                if in_reset:
                    in_reset = not RESET_END.match(code)
                    continue
                if GENERATE.search(code):
                    continue

                words = " ".join(code.split())
                if (not code.strip() or SKIP.match(code) or (relative, number) in taken
                        or (relative, words) in taken):
                    continue
                key = f"{relative}:{number}"
                if CONTROL.search(code) and faults(code, CONTROL_OPERATORS):
                    control.append(key)
                elif not CONTROL.search(code) and faults(code, DATA_OPERATORS):
                    data.append(key)
    return control, data


def shuffle(keys, count, source):
    with tempfile.NamedTemporaryFile("w", suffix=".txt") as listing:
        listing.write("\n".join(keys) + "\n")
        listing.flush()
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source}", listing.name],
            check=True, capture_output=True, text=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines into the table.")
    parser.add_argument("--root", default=".")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--control", type=int, default=None,
                        help="rows of control logic among them (half by default)")
    parser.add_argument("--units", nargs="+", default=UNITS)
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    options = parser.parse_args()

    root = Path(options.root)
    table = root / options.table
    source = random_source(table.parent / "random_source.bin")

    # Later draws keep every row and only add new ones
    rows = []
    if table.exists():
        lines = [line for line in table.read_text().splitlines() if not line.startswith("#")]
        rows = list(csv.DictReader(lines))
    # A row's line is taken by number and by text, since edits move lines
    taken = {(row["file"], int(row["line"])) for row in rows}
    taken |= {(row["file"], " ".join(row["old"].split())) for row in rows}
    next_id = max((int(row["id"]) for row in rows), default=0) + 1

    control, data = candidates(root, options.units, taken)
    control_count = options.count // 2 if options.control is None else options.control
    data_count = options.count - control_count
    if len(control) < control_count or len(data) < data_count:
        sys.exit(f"too few lines: {len(control)} control, {len(data)} data")

    drawn = [(key, CONTROL_OPERATORS) for key in shuffle(control, control_count, source)]
    drawn += [(key, DATA_OPERATORS) for key in shuffle(data, data_count, source)]
    for key, operators in sorted(drawn, key=lambda item: (item[0].split(":")[0],
                                                          int(item[0].split(":")[1]))):
        file_name, number = key.rsplit(":", 1)
        text = (root / file_name).read_text().splitlines()[int(number) - 1]
        code = text.split("//", 1)[0].rstrip()
        choices = faults(code, operators)
        name, new = choices[next_id % len(choices)]
        rows.append({"id": str(next_id), "file": file_name, "line": number,
                     "old": code.strip(), "new": new.strip(), "build": DEFAULT_BUILD,
                     "test": "", "cycles": ""})
        print(f"{next_id:3} {name:20} {key}")
        next_id += 1

    # Comment lines of an existing table (waiver reasons) are kept
    header = HEADER
    if table.exists():
        header = [line for line in table.read_text().splitlines() if line.startswith("#")]
    with open(table, "w", newline="") as output:
        output.write("\n".join(header) + "\n")
        writer = csv.DictWriter(output, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
