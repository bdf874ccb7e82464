#!/usr/bin/env python3
# ==============================================================================
# prepare.py : mutated module copies and proof file for one mutant row
# ==============================================================================

import argparse
import re
import shutil
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "dv" / "mutants"))
import run  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description="Prepare the equivalence proof of a mutant row.")
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--row", required=True)
    parser.add_argument("--files", nargs="+", required=True)
    parser.add_argument("--rename", nargs="+", required=True)
    parser.add_argument("--proof", required=True)
    parser.add_argument("--out", required=True)
    options = parser.parse_args()

    rows = [row for row in run.read_table(options.table) if row["id"] == options.row]
    if len(rows) != 1:
        sys.exit(f"prepare.py: row {options.row} is not in {options.table}")
    row = rows[0]
    if row["file"] not in options.files:
        sys.exit(f"prepare.py: row {options.row} changes {row['file']}, which is not copied")

    # Mutated copy of the listed files, with the listed modules renamed
    out = Path(options.out)
    if out.exists():
        shutil.rmtree(out)
    for name in options.files:
        (out / name).parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(name, out / name)
    problem = run.apply_row(out, row)
    if problem:
        sys.exit(f"prepare.py: row {options.row}: {problem}")
    pattern = re.compile(r"\b(" + "|".join(map(re.escape, options.rename)) + r")\b")
    mutant = out / "mutant"
    mutant.mkdir()
    for name in options.files:
        text = pattern.sub(lambda match: match.group(1) + "_mutant", (out / name).read_text())
        (mutant / Path(name).name).write_text(text)

    # Proof file with the repository and the copy filled in
    proof = Path(options.proof).read_text()
    proof = proof.replace("{repository}", str(Path.cwd().resolve()))
    proof = proof.replace("{mutant}", str(mutant.resolve()))
    proof = proof.replace("{proofs}", str(Path(options.proof).parent.resolve()))
    (out / Path(options.proof).name).write_text(proof)


if __name__ == "__main__":
    main()
