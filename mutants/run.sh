#!/usr/bin/env bash
# =============================================================================
# run.sh : run the enabled mutant rows
# =============================================================================
# usage: run.sh [ID...]   (default: every row whose unit is in mutants/enabled.txt)
# These are deliberate test bugs, applied only to copies under build/mutants.
set -u
cd "$(dirname "$0")/.." || exit 1
[ -f mutants/table.csv ] || { echo "FAIL no mutant table"; exit 1; }
mkdir -p build/mutants

rows=$(python3 - "$@" <<'PY'
import csv, sys
wanted = set(sys.argv[1:])
enabled = {l.split()[0] for l in open("mutants/enabled.txt")
           if l.strip() and not l.startswith("#")}
for row in csv.DictReader(l for l in open("mutants/table.csv") if not l.startswith("#")):
    unit = row["file"].split("/")[1]
    if (wanted and row["id"] in wanted) or (not wanted and unit in enabled):
        print(row["id"], row["test"])
PY
)
if [ -z "$rows" ]; then
  echo "FAIL no mutant rows selected"
  exit 1
fi

# Rows whose test runs on the four-slice testbench rebuild that model, and each
# verilation holds about 2 GB, so they run MUTANT_TOP_JOBS at a time. They
# start first, because they take longest, and the unit rows run beside them.
# Their unchanged C++ files come from the compiler cache when the tests have
# been built first with the same instrumentation.
four_slice=$(awk '$4 == "blr_tb_top" {print $1}' dv/tests.txt)
unit_rows=$(echo "$rows" | while read -r id test; do
  echo "$four_slice" | grep -qx "$test" || echo "$id $test"
done)
top_rows=$(echo "$rows" | while read -r id test; do
  echo "$four_slice" | grep -qx "$test" && echo "$id $test"
done)
: >build/mutants/results.txt
: >build/mutants/top_results.txt
start=$(date +%s)
top_pid=""
if [ -n "$top_rows" ]; then
  echo "$top_rows" | xargs -P "${MUTANT_TOP_JOBS:-1}" -L 1 bash mutants/run_one.sh \
    >build/mutants/top_results.txt &
  top_pid=$!
fi
if [ -n "$unit_rows" ]; then
  echo "$unit_rows" | xargs -P "${MUTANT_JOBS:-4}" -L 1 bash mutants/run_one.sh |
    tee -a build/mutants/results.txt
  echo "unit rows took $(( $(date +%s) - start )) s"
fi
if [ -n "$top_pid" ]; then
  wait "$top_pid"
  tee -a build/mutants/results.txt <build/mutants/top_results.txt
  echo "four-slice rows took $(( $(date +%s) - start )) s"
fi

# Every row must give a result; only a kill, a changed line or a waiver passes.
total=$(echo "$rows" | wc -l)
done_rows=$(grep -cE "^(KILLED|SURVIVED|GONE|BUILD-ERROR|TIMEOUT|NOTEST) " build/mutants/results.txt)
killed=$(grep -c "^KILLED" build/mutants/results.txt)
bad=0
if [ "$done_rows" != "$total" ]; then
  echo "FAIL $done_rows results for $total rows"
  bad=1
fi
while read -r status id _; do
  case "$status" in
    KILLED | GONE) ;;
    SURVIVED)
      if grep -q "^$id\b" mutants/waived.txt 2>/dev/null; then
        echo "WAIVED $id (mutants/waived.txt)"
      elif bash mutants/proofs/prove.sh "$id" | tail -1 | grep -q "^PROVED $id"; then
        echo "EQUIVALENT $id (proved by mutants/proofs/prove.sh)"
      else
        bad=1
      fi
      ;;
    *)
      if grep -q "^$id\b" mutants/known_survivors.txt 2>/dev/null; then
        echo "KNOWN $id (listed in mutants/known_survivors.txt and doc/known_issues.rst)"
      else
        bad=1
      fi
      ;;
  esac
done <build/mutants/results.txt
echo "mutants: $killed killed of $total run"
[ "$bad" = 0 ]
