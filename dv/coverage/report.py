#!/usr/bin/env python3
# =============================================================================
# report.py : RTL coverage figures and cover points
# =============================================================================

import argparse
import collections
import os
import re
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

BRANCH_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
KNOWN_TYPES = {"line", "branch", "user", "covergroup", "toggle", "expr", "fsm"}

# Cover points of the test plan (Bolster-LLC Slice Verification, section 4)
PLAN_POINTS = [
    "snp_shared", "snp_unique", "snp_stash", "stash_pull", "stash_decline",
    "write_back_cancel", "clean_unique_data", "poison_delivered",
    "grant_shared", "retry_ack", "domain_reset",
]
PLAN_GROUP = "plan_cg"


class CoverageError(Exception):
    pass


# -----------------------------------------------------------------------------
# Data file
# -----------------------------------------------------------------------------
def parse_key(text):
    fields = {}
    for item in text.split("\x01"):
        if not item:
            continue
        if "\x02" not in item:
            raise CoverageError(f"unparsed key field {item!r}")
        name, value = item.split("\x02", 1)
        fields[name] = value
    return fields


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        lines = handle.read().split("\n")
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{path}: not a coverage data file")
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip():
            continue
        match = pattern.match(line)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line")
        fields = parse_key(match.group(1))
        kind = fields.get("t")
        if kind not in KNOWN_TYPES:
            raise CoverageError(f"{path}:{number}: unknown point type {kind!r}")
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def span_lines(fields):
    lines = set()
    spec = fields.get("S") or fields.get("l", "")
    for part in spec.split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


# -----------------------------------------------------------------------------
# Exclusions and known shortfalls
# -----------------------------------------------------------------------------
def read_exclusions(path):
    entries = []
    for number, line in enumerate(open(path), start=1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3 or not re.fullmatch(r"\d+(-\d+)?", parts[1]):
            raise CoverageError(f"{path}:{number}: expected FILE LINES REASON")
        first, _, last = parts[1].partition("-")
        entries.append({"file": parts[0], "first": int(first),
                        "last": int(last or first), "reason": parts[2],
                        "used": False, "where": f"{path}:{number}"})
    return entries


def excluded(entries, file, line):
    for entry in entries:
        if entry["file"] == file and entry["first"] <= line <= entry["last"]:
            entry["used"] = True
            return True
    return False


def read_shortfalls(path):
    listed = {}
    if not os.path.exists(path):
        return listed
    for number, line in enumerate(open(path), start=1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3:
            raise CoverageError(f"{path}:{number}: expected NAME MEASURED REASON")
        listed[parts[0]] = {"measured": parts[1], "reason": parts[2]}
    return listed


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
def unit_of(file):
    parts = file.split("/")
    return parts[1] if len(parts) > 2 else parts[0]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figures(points, exclusions):
    lines = collections.defaultdict(bool)
    arms = collections.defaultdict(bool)
    arm_text = {}
    for point in points:
        file = point.get("f", "")
        if not file.startswith("rtl/"):
            continue
        hit = point["count"] > 0
        if point["t"] == "line":
            for line in span_lines(point):
                if not excluded(exclusions, file, line):
                    lines[(file, line)] |= hit
        if point["t"] == "branch" or (point["t"] == "line" and point.get("o") in BRANCH_ARMS):
            line = int(point["l"])
            if not excluded(exclusions, file, line):
                key = (file, line, point.get("n", ""), point.get("o", ""))
                arms[key] |= hit
                arm_text[key] = point.get("o", "")
    return lines, arms


def summarize(lines, arms):
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (file, _), hit in lines.items():
        units[unit_of(file)][0] += hit
        units[unit_of(file)][1] += 1
    for (file, *_), hit in arms.items():
        units[unit_of(file)][2] += hit
        units[unit_of(file)][3] += 1
    return units


def ranges(numbers):
    numbers = sorted(numbers)
    out = []
    for number in numbers:
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in out)


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--data-dir", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--shortfalls", required=True)
    parser.add_argument("--uncovered", help="write the uncovered lines and arms to this file")
    args = parser.parse_args()

    failures = []
    known = []

    # Every listed test must have left a data file
    tests = [l.split()[0] for l in open(args.tests)
             if l.strip() and not l.lstrip().startswith("#")]
    if not tests:
        raise CoverageError(f"no tests in {args.tests}")
    shortfalls = read_shortfalls(args.shortfalls)
    for test in tests:
        path = os.path.join(args.data_dir, f"{test}.dat")
        if not os.path.isfile(path) or os.path.getsize(path) == 0:
            # A test that stops on an RTL assertion writes no data. It passes
            # here only when listed, and its coverage is then not counted.
            if f"data:{test}" in shortfalls:
                known.append(f"no data file for {test} ({shortfalls[f'data:{test}']['reason']})")
            else:
                failures.append(f"missing data file for {test}")
        else:
            read_points(path)
    if failures:
        for failure in failures:
            print(f"FAIL {failure}")
        print("coverage: FAIL (a data file is missing, so no figure is given)")
        return 1

    points = read_points(args.merged)
    exclusions = read_exclusions(args.exclusions)
    lines, arms = figures(points, exclusions)
    if not lines or not arms:
        raise CoverageError("no RTL line or branch points in the merged data")
    for entry in exclusions:
        if not entry["used"]:
            failures.append(f"exclusion {entry['where']} matches no point")

    # Line and branch figures per unit
    units = summarize(lines, arms)
    print(f"{'Unit':<12} {'Lines':>13} {'%':>6}   {'Branches':>13} {'%':>6}")
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        lh, lt, bh, bt = units[unit]
        total = [a + b for a, b in zip(total, units[unit])]
        print(f"{unit:<12} {lh:>6}/{lt:<6} {percent(lh, lt):6.1f}   {bh:>6}/{bt:<6} {percent(bh, bt):6.1f}")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    print(f"{'overall':<12} {total[0]:>6}/{total[1]:<6} {line_pct:6.1f}   "
          f"{total[2]:>6}/{total[3]:<6} {branch_pct:6.1f}")
    print(f"targets: lines {LINE_TARGET:.0f} %, branches {BRANCH_TARGET:.0f} %")

    for name, value, target in (("line", line_pct, LINE_TARGET),
                                ("branch", branch_pct, BRANCH_TARGET)):
        if value >= target:
            continue
        entry = shortfalls.get(name)
        if entry and value >= float(entry["measured"]) - 0.05:
            known.append(f"{name} coverage {value:.1f} % below {target:.0f} % "
                         f"(listed at {entry['measured']} %: {entry['reason']})")
        else:
            failures.append(f"{name} coverage {value:.1f} % below {target:.0f} %")

    # Cover points of the test plan, from the covergroup
    print("Test-plan cover points (covergroup plan_cg):")
    plan = collections.defaultdict(int)
    plan_seen = set()
    for point in points:
        if point["t"] == "covergroup" and PLAN_GROUP in point.get("page", ""):
            parts = point.get("h", "").split(".")
            if len(parts) < 3:
                raise CoverageError(f"unparsed covergroup bin {point.get('h')}")
            plan[parts[-2]] += point["count"]
            plan_seen.add(parts[-2])
    for name in PLAN_POINTS:
        if name not in plan_seen:
            failures.append(f"cover point {name} not in the data file")
            print(f"  {name:<20} ABSENT")
            continue
        state = "hit" if plan[name] else "MISSED"
        print(f"  {name:<20} {state:<6} {plan[name]} tests")
        if not plan[name]:
            if f"cover:{name}" in shortfalls:
                known.append(f"cover point {name} missed ({shortfalls[f'cover:{name}']['reason']})")
            else:
                failures.append(f"cover point {name} missed")

    # Cover properties of the RTL
    # Parameterized copies of a module count as one cover property
    rtl_covers = collections.defaultdict(int)
    for point in points:
        if point["t"] == "user" and point.get("f", "").startswith("rtl/"):
            module = point.get("page", "").split("/", 1)[-1].split("__")[0]
            rtl_covers[(module, point.get("o", ""))] += point["count"]
    if not rtl_covers:
        raise CoverageError("no RTL cover properties in the merged data")
    missed = sorted(k for k, v in rtl_covers.items() if not v)
    print(f"RTL cover properties: {len(rtl_covers) - len(missed)} hit of {len(rtl_covers)}")
    for module, name in sorted(rtl_covers):
        state = "hit" if rtl_covers[(module, name)] else "MISSED"
        print(f"  {module + '.' + name:<48} {state:<6} {rtl_covers[(module, name)]}")
    for module, name in missed:
        key = f"cover:{module}.{name}"
        if key in shortfalls:
            known.append(f"cover property {module}.{name} missed ({shortfalls[key]['reason']})")
        else:
            failures.append(f"cover property {module}.{name} missed")

    # Uncovered lines and arms
    if args.uncovered:
        by_file = collections.defaultdict(lambda: [set(), []])
        for (file, line), hit in lines.items():
            if not hit:
                by_file[file][0].add(line)
        for (file, line, _, arm), hit in arms.items():
            if not hit:
                by_file[file][1].append(f"{line}:{arm}")
        with open(args.uncovered, "w") as handle:
            for file in sorted(by_file):
                missed_lines, missed_arms = by_file[file]
                handle.write(f"{file}\n  lines {ranges(missed_lines)}\n"
                             f"  arms  {' '.join(sorted(missed_arms, key=lambda a: int(a.split(':')[0])))}\n")
        print(f"uncovered lines and arms: {args.uncovered}")

    # A listed miss that is now hit should leave the list
    for key in sorted(shortfalls):
        if key.startswith("cover:"):
            name = key[len("cover:"):]
            module, _, prop = name.partition(".")
            if plan.get(name) or rtl_covers.get((module, prop)):
                print(f"note: {key} is listed in {args.shortfalls} but was hit")

    for item in known:
        print(f"KNOWN {item}")
    for failure in failures:
        print(f"FAIL {failure}")
    print(f"coverage: {'FAIL' if failures else 'PASS'} "
          f"(lines {line_pct:.1f} %, branches {branch_pct:.1f} %)")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, ValueError) as error:
        print(f"FAIL coverage report: {error}")
        print("coverage: FAIL")
        sys.exit(1)
