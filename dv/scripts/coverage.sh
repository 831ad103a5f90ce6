#!/usr/bin/env bash
# =============================================================================
# coverage.sh : merge the coverage data of the test list and report it
# =============================================================================
# usage: coverage.sh JOBS [TESTLIST]   (default dv/tests.txt)
set -u
jobs=${1:-2}
list=${2:-dv/tests.txt}
cd "$(dirname "$0")/../.." || exit 1
out=build/cov/$(basename "$list" .txt)

for tool in verilator_coverage python3; do
  command -v "$tool" >/dev/null || { echo "FAIL missing tool: $tool"; exit 1; }
done

# The data comes from make test when it ran the same list on instrumented
# builds. Otherwise the suite is run here, and its pass or fail is make
# test's business; only the data files count.
mkdir -p "$out"
grep -v '^\s*#' "$list" | grep -v '^\s*$' >"$out/list"
if ! cmp -s "$out/list" "$out/suite.done" 2>/dev/null; then
  echo "coverage: running $list on instrumented builds"
  SIM_COVERAGE=1 bash dv/scripts/run_suite.sh "$list" "$jobs" >"$out/suite.log" 2>&1
  grep -E "^(BUILT|FAIL|builds took|tests took|[0-9]+ passed)" "$out/suite.log"
fi

# Merge
shopt -s nullglob
files=("$out"/data/*.dat)
if [ ${#files[@]} = 0 ]; then
  echo "FAIL no coverage data files in $out/data"
  exit 1
fi
rm -rf "$out/merged.dat" "$out/annotated"
if ! verilator_coverage --write "$out/merged.dat" "${files[@]}" >"$out/merge.log" 2>&1; then
  cat "$out/merge.log"
  echo "FAIL verilator_coverage could not merge the data files"
  exit 1
fi
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" >>"$out/merge.log" 2>&1 ||
  echo "note: annotated sources were not written (see $out/merge.log)"

python3 dv/coverage/report.py --merged "$out/merged.dat" --data-dir "$out/data" \
  --tests "$out/list" --exclusions dv/coverage/exclusions.txt \
  --shortfalls dv/coverage/known_shortfalls.txt --uncovered "$out/uncovered.txt"
