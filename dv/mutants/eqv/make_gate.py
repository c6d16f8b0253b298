#!/usr/bin/env python3
"""Write the mutated copy of one table row's file, with its module renamed.

usage: make_gate.py ID OUTFILE
The row's old text must still be on its line, as in the mutant run.
"""
import csv
import re
import sys

TABLE = "dv/mutants/mutants.tsv"


def main():
    row_id, out = sys.argv[1], sys.argv[2]
    with open(TABLE) as handle:
        rows = [r for r in csv.DictReader(handle, delimiter="\t") if r["id"] == row_id]
    if len(rows) != 1:
        sys.exit(f"make_gate: row {row_id} not in the table")
    row = rows[0]
    lines = open(row["file"]).read().split("\n")
    number = int(row["line"]) - 1
    if lines[number].strip() != row["old"]:
        sys.exit(f"make_gate: line {row['line']} of {row['file']} changed since the draw")
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    text, count = re.subn(r"^module\s+(\w+)", r"module \1_mutant", "\n".join(lines), count=1,
                          flags=re.M)
    if count != 1:
        sys.exit("make_gate: no module header")
    with open(out, "w") as handle:
        handle.write(text)


if __name__ == "__main__":
    main()
