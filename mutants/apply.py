#!/usr/bin/env python3
# =============================================================================
# apply.py : apply one mutant row to a copy of the tree
# =============================================================================
"""Usage: apply.py ID COPY. Exits 2 when the row's line has changed."""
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
        sys.exit(2)
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


if __name__ == "__main__":
    main()
