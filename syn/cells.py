#!/usr/bin/env python3
# =============================================================================
# cells.py : cells, flops and macros per unit from Yosys statistics
# =============================================================================
# usage: cells.py STAT_JSON TOP [DEPTH]
import json
import re
import sys
from collections import Counter
from pathlib import Path

FLOP = re.compile(r"^(ASYNC_DFF|DFF|SDF)")
LATCH = re.compile(r"^(DHL|DLL)")
MACRO = re.compile(r"^fake(ram|regfile)")
GATE = re.compile(r"^ICG")


def fail(message):
    print(f"FAIL cells: {message}")
    sys.exit(1)


def main():
    if len(sys.argv) < 3:
        fail("usage: cells.py STAT_JSON TOP [DEPTH]")
    # Folder of rtl/ that holds each module, for the per-unit sums
    folder = {}
    for source in Path(__file__).resolve().parent.parent.glob("rtl/*/*.sv"):
        for match in re.finditer(r"^module\s+(\w+)", source.read_text(), re.M):
            folder[match.group(1)] = source.parent.name
    stat_path, top = sys.argv[1], sys.argv[2]
    depth = int(sys.argv[3]) if len(sys.argv) > 3 else 2
    try:
        modules = json.load(open(stat_path))["modules"]
    except (OSError, ValueError, KeyError) as error:
        fail(f"cannot read {stat_path}: {error}")
    modules = {name.lstrip("\\"): body for name, body in modules.items()}
    if top not in modules:
        fail(f"top module {top} missing from the statistics")

    # Totals per module, children included
    totals = {}

    def total(name):
        if name in totals:
            return totals[name]
        counts = Counter()
        for kind, number in modules[name]["num_cells_by_type"].items():
            kind = kind.lstrip("\\")
            if kind in modules:
                for key, value in total(kind).items():
                    counts[key] += value * number
                continue
            counts["cells"] += number
            if FLOP.match(kind):
                counts["flops"] += number
            elif LATCH.match(kind):
                counts["latches"] += number
            elif MACRO.match(kind):
                counts["macros"] += number
                counts["macro " + kind] += number
            elif GATE.match(kind):
                counts["clock gates"] += number
        totals[name] = counts
        return counts

    def own(name):
        counts = Counter(total(name))
        for kind, number in modules[name]["num_cells_by_type"].items():
            kind = kind.lstrip("\\")
            if kind in modules:
                for key, value in total(kind).items():
                    counts[key] -= value * number
        return counts

    def label(name):
        # Parameterized modules carry their instance path after a dollar sign
        return re.sub(r"\$.*", "", name.split("\\")[-1])

    def row(indent, name, number, counts):
        text = f"{indent}{name}" + (f" x{number}" if number > 1 else "")
        print(f"{text:<44}{counts['cells']:>10,}{counts['flops']:>9,}"
              f"{counts['macros']:>8,}{counts['clock gates']:>7,}")

    def walk(name, level, number):
        children = [(kind.lstrip("\\"), count)
                    for kind, count in modules[name]["num_cells_by_type"].items()
                    if kind.lstrip("\\") in modules]
        if level >= depth or not children:
            return
        indent = "  " * (level + 1)

        # Copies of one module, parameterized or not, share a row
        groups = {}
        for child, count in children:
            groups.setdefault(label(child), []).append((child, count))
        ordered = sorted(groups.items(),
                         key=lambda item: -sum(total(c)["cells"] * n for c, n in item[1]))
        for group, members in ordered:
            scaled = Counter()
            for child, count in members:
                for key, value in total(child).items():
                    scaled[key] += value * count
            row(indent, group, sum(count for _, count in members), scaled)
            if len(members) == 1:
                walk(members[0][0], level + 1, members[0][1])
        row(indent, "(own logic)", 1, own(name))

    whole = total(top)
    if whole["cells"] == 0:
        fail(f"{top} has no cells")

    # Kept modules below the top, summed by the rtl/ folder they come from.
    # Units that synthesis flattened count as the top's own logic.
    units = {}
    for kind, count in modules[top]["num_cells_by_type"].items():
        kind = kind.lstrip("\\")
        if kind not in modules:
            continue
        unit = folder.get(label(kind))
        if unit is None:
            fail(f"no rtl folder holds module {label(kind)}")
        counts = units.setdefault(unit, Counter())
        for key, value in total(kind).items():
            counts[key] += value * count
    print("== Cells per unit")
    print(f"{'Unit':<44}{'cells':>10}{'flops':>9}{'macros':>8}{'ICGs':>7}")
    for unit, counts in sorted(units.items(), key=lambda item: -item[1]["cells"]):
        row("", unit, 1, counts)
    row("", "(own logic of the top)", 1, own(top))
    row("", "total", 1, whole)

    print("== Hierarchy")
    print(f"{'Instance':<44}{'cells':>10}{'flops':>9}{'macros':>8}{'ICGs':>7}")
    row("", top, 1, whole)
    walk(top, 0, 1)

    print("== Totals")
    print(f"cells {whole['cells']:,}")
    print(f"flops {whole['flops']:,}")
    print(f"latches {whole['latches']:,}")
    print(f"clock gates {whole['clock gates']:,}")
    print(f"macros {whole['macros']:,}")
    for key in sorted(k for k in whole if k.startswith("macro ")):
        print(f"  {key[6:]} {whole[key]:,}")


if __name__ == "__main__":
    main()
