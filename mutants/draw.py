#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines and faults into the table
# =============================================================================
"""Draw one-line RTL faults.

Lines are shuffled once with shuf from a fixed random source, and each drawn
line gets the first operator of the fixed list that applies to it. Half the
rows come from control logic. Existing rows are kept; a new draw only appends.

A line whose text occurs more than once in its file is not drawn, because
apply.py finds a line that other edits have moved by its text. --files limits
the draw to the named files, each optionally with line ranges
(rtl/power/blr_power_ctrl.sv:80-339 or file.sv:10-20,40-60).
"""
import argparse
import csv
import pathlib
import re
import subprocess

OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![->=])>(?![>=])", ">="),
    ("plus-to-minus", r"\+ 1", "- 1"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?![&|^])", ""),
    ("band-to-bor", r"(?<![&])&(?![&=])", "|"),
    ("bor-to-band", r"(?<![|])\|(?![|=])", "&"),
]

CONTROL = re.compile(
    r"valid|ready|state|busy|free|grant|stall|replay|credit|count|cnt|"
    r"\bif\b|\bcase\b|pending|active|head|tail|wait")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|"
                  r"localparam|typedef|assert|cover|\w+\s*:\s*assert)")
NOTE = ("# Deliberate test bugs: each row is applied only to a copy under "
        "build/mutants, never to the product.\n")
HEADER = ["id", "file", "line", "class", "operator", "old", "new", "test"]


def parse_files(specs):
    ranges = {}
    for spec in specs:
        rel, _, spans = spec.partition(":")
        ranges[rel] = []
        for span in filter(None, spans.split(",")):
            first, _, last = span.partition("-")
            ranges[rel].append((int(first), int(last or first)))
    return ranges


def candidates(root, ranges=None):
    rows = []
    for path in sorted(root.glob("rtl/**/*.sv")):
        rel = path.relative_to(root).as_posix()
        if rel.startswith("rtl/pkg/"):
            continue
        if ranges is not None and rel not in ranges:
            continue
        lines = path.read_text().splitlines()
        uses = {}
        for text in lines:
            uses[text.strip()] = uses.get(text.strip(), 0) + 1

        # An assertion runs until its parentheses close, which may be several
        # lines after a line that happens to end in one.
        depth = 0
        for number, text in enumerate(lines, 1):
            code = text.split("//")[0]
            if depth == 0 and ("BLR_ASSERT" in text or "BLR_COVER" in text):
                depth = max(code.count("(") - code.count(")"), 0)
                continue
            if depth > 0:
                depth = max(depth + code.count("(") - code.count(")"), 0)
                continue
            if SKIP.match(text) or not text.strip():
                continue
            if uses[text.strip()] > 1:
                continue
            if ranges and ranges[rel] and not any(
                    first <= number <= last for first, last in ranges[rel]):
                continue
            for name, pattern, new in OPERATORS:
                if re.search(pattern, code):
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((rel, number, kind, name, pattern, new))
                    break
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="bolster-llc-mutants")
    parser.add_argument("--table", default="mutants/table.csv")
    parser.add_argument("--files", nargs="+", metavar="FILE[:FIRST-LAST,...]")
    args = parser.parse_args()
    root = pathlib.Path(__file__).resolve().parent.parent
    table = root / args.table

    existing = []
    if table.exists():
        with table.open() as handle:
            existing = list(csv.DictReader(l for l in handle if not l.startswith("#")))
    taken = {(row["file"], row["line"]) for row in existing}

    ranges = parse_files(args.files) if args.files else None
    pool = [c for c in candidates(root, ranges) if (c[0], str(c[1])) not in taken]
    keys = "\n".join(f"{i}" for i in range(len(pool)))
    shuffled = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes '{args.seed}')"],
        input=keys.encode(), capture_output=True, check=True).stdout.decode().split()

    want = {"control": args.count // 2, "data": args.count - args.count // 2}
    drawn = []
    for key in shuffled:
        rel, number, kind, name, pattern, new = pool[int(key)]
        if want[kind] == 0:
            continue
        want[kind] -= 1
        old = (root / rel).read_text().splitlines()[number - 1]
        mutated = re.sub(pattern, new, old, count=1)
        drawn.append((rel, number, kind, name, old.strip(), mutated.strip()))
        if not any(want.values()):
            break

    next_id = len(existing) + 1
    with table.open("w", newline="") as handle:
        handle.write(NOTE)
        writer = csv.DictWriter(handle, fieldnames=HEADER, lineterminator="\n")
        writer.writeheader()
        for row in existing:
            writer.writerow(row)
        for offset, (rel, number, kind, name, old, new) in enumerate(drawn):
            writer.writerow({"id": f"M{next_id + offset:02d}", "file": rel,
                             "line": number, "class": kind, "operator": name,
                             "old": old, "new": new, "test": "unassigned"})
    print(f"drew {len(drawn)} rows into {args.table}")


if __name__ == "__main__":
    main()
