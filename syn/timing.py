#!/usr/bin/env python3
# =============================================================================
# timing.py : slack summary per unit from the OpenSTA log
# =============================================================================
# usage: timing.py STA_LOG
import re
import sys
from collections import defaultdict

SECTIONS = ["Slack", "Worst paths", "Violating endpoints", "Worst path", "End"]


def fail(message):
    print(f"FAIL timing: {message}")
    sys.exit(1)


def unit_of(pin):
    # Kept boundaries print as slashes and flattened ones as dots
    if "/" not in pin:
        return "(top-level ports)"
    head = pin.split("/")[0]
    if "$_" in head:
        return "(top-level flops)"
    return head.split(".")[0]


def main():
    if len(sys.argv) != 2:
        fail("usage: timing.py STA_LOG")
    try:
        lines = open(sys.argv[1]).read().splitlines()
    except OSError as error:
        fail(f"cannot read {sys.argv[1]}: {error}")

    errors = [line for line in lines if re.match(r"^(Error|\[ERROR)", line)]
    if errors:
        fail("OpenSTA reported errors: " + errors[0])

    # Split the log into its sections
    body = defaultdict(list)
    current = None
    for line in lines:
        match = re.match(r"^== (.*)$", line)
        if match:
            current = match.group(1)
            if current not in SECTIONS:
                fail(f"unknown section {current}")
            body[current] = []
            continue
        if current:
            body[current].append(line)
    missing = [name for name in SECTIONS if name not in body]
    if missing:
        fail("missing report sections: " + ", ".join(missing))

    # Slack
    wns = tns = worst = None
    for line in body["Slack"]:
        match = re.match(r"^worst slack( max)?\s+(-?[\d.]+)", line)
        if match:
            worst = float(match.group(2))
        match = re.match(r"^(wns|tns)( max)?\s+(-?[\d.]+)", line)
        if match:
            value = float(match.group(3))
            if match.group(1) == "wns":
                wns = value
            else:
                tns = value
    if wns is None or tns is None or worst is None:
        fail("no worst slack, WNS or TNS line")

    # Worst paths, one line each: start (cell) end (cell) slack
    paths = []
    for line in body["Worst paths"]:
        parts = [part for part in re.split(r"\s+\([^)]*\)\s*", line.strip()) if part]
        if len(parts) == 3 and re.match(r"^-?[\d.]+$", parts[2]):
            paths.append((parts[0], parts[1], float(parts[2])))
    if not paths:
        fail("no path in the worst-path report (is the clock constrained?)")

    # Violating endpoints per unit
    per_unit = defaultdict(lambda: [0, 0.0])
    for line in body["Violating endpoints"]:
        match = re.match(r"^(\S+)( \(.*\))?\s+-?\d+\s+-?\d+\s+(-\d+) \(VIOLATED\)$", line)
        if match:
            entry = per_unit[unit_of(match.group(1))]
            entry[0] += 1
            entry[1] = min(entry[1], float(match.group(3)))
    violating = sum(count for count, _ in per_unit.values())
    if wns < 0 and violating == 0:
        fail("negative WNS but no violating endpoint parsed")

    if not any("slack" in line for line in body["Worst path"]):
        fail("the worst path report has no slack line")

    print("== Timing at the slow corner, 2,604 ps")
    print(f"worst slack {worst:.0f} ps")
    print(f"WNS {wns:.0f} ps")
    print(f"TNS {tns:.0f} ps")
    print(f"violating endpoints {violating}")
    if per_unit:
        print(f"{'Unit':<40}{'endpoints':>10}{'worst ps':>10}")
        for unit, (count, worst) in sorted(per_unit.items(), key=lambda item: item[1][1]):
            print(f"{unit:<40}{count:>10}{worst:>10.0f}")
    # Paths that differ only in bit, row or column indices form one family
    print("== Worst path families")
    families = {}
    for start, end, slack in paths:
        key = (re.sub(r"\[\d+\]", "[*]", start), re.sub(r"\[\d+\]", "[*]", end))
        if key not in families:
            families[key] = slack
    for (start, end), slack in list(families.items())[:25]:
        print(f"{slack:>7.0f}  {start}  ->  {end}")


if __name__ == "__main__":
    main()
