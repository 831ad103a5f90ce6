#!/usr/bin/env python3
# =============================================================================
# apply.py : apply one mutant row to a copy of the tree
# =============================================================================
"""Usage: apply.py ID COPY. Exits 2 when the row's line is gone.

A line that other edits have moved is found by its text, as long as exactly one
line of the file carries it."""
import csv
import sys


def main():
    mutant, copy = sys.argv[1], sys.argv[2]
    with open("mutants/table.csv") as handle:
        rows = csv.DictReader(line for line in handle if not line.startswith("#"))
        row = next(r for r in rows if r["id"] == mutant)
    path = f"{copy}/{row['file']}"
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            sys.exit(2)
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


if __name__ == "__main__":
    main()
