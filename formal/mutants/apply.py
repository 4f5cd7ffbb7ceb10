#!/usr/bin/env python3
"""Writes the file of one mutant table row with the row's line as the design has it or as mutated."""

import os
import sys
from pathlib import Path

COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
PROOF_COLUMNS = ["id", "top", "parameters", "sources", "control_line", "control_old", "control_new", "result"]


def find(lines, number, texts):
    """Index of the line that holds one of the texts: the numbered one, or else the only one in the file,
    because edits above a line move it."""
    if number - 1 < len(lines) and lines[number - 1].strip() in texts:
        return number - 1
    places = [k for k, line in enumerate(lines) if line.strip() in texts]
    return places[0] if len(places) == 1 else None


def control_of(wanted):
    for text in Path("formal/mutants/proofs.tsv").read_text().splitlines():
        proof = dict(zip(PROOF_COLUMNS, text.split("\t")))
        if proof["id"] == wanted:
            return proof
    return None


def main():
    # Run from the repository root or from a mutated copy of it: the line may hold either text.
    if len(sys.argv) != 4 or sys.argv[2] not in ("gold", "gate"):
        print("usage: apply.py ID gold|gate FOLDER")
        return 2
    wanted, side, folder = sys.argv[1], sys.argv[2], Path(sys.argv[3])
    for text in Path("dv/mutants.tsv").read_text().splitlines():
        if text.startswith("#") or not text.strip():
            continue
        row = dict(zip(COLUMNS, text.split("\t")))
        if row["id"] != wanted:
            continue
        lines = Path(row["file"]).read_text().split("\n")
        number = find(lines, int(row["line"]), (row["old"], row["new"]))
        if number is None:
            print(f"apply.py: {row['file']}:{row['line']} holds neither line of {wanted}")
            return 1
        indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
        lines[number] = indent + (row["old"] if side == "gold" else row["new"])

        # With MUTANT_CONTROL set, the gate side is the control mutant of the row instead, which the
        # same job must fail.
        if side == "gate" and os.environ.get("MUTANT_CONTROL"):
            proof = control_of(wanted)
            if proof is None:
                print(f"apply.py: no control for {wanted}")
                return 1
            lines[number] = indent + row["old"]
            control = find(lines, int(proof["control_line"]), (proof["control_old"],))
            if control is None:
                print(f"apply.py: {row['file']}:{proof['control_line']} does not hold the control line of {wanted}")
                return 1
            control_indent = lines[control][: len(lines[control]) - len(lines[control].lstrip())]
            lines[control] = control_indent + proof["control_new"]
        folder.mkdir(parents=True, exist_ok=True)
        (folder / Path(row["file"]).name).write_text("\n".join(lines))
        return 0
    print(f"apply.py: no row {wanted}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
