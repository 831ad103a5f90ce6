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
# verilation holds about 2 GB, so no more than MUTANT_TOP_JOBS of them run at a
# time. All rows share one pool of MUTANT_JOBS slots. A free slot goes to the
# next four-slice row while the cap allows, because those rows take longest,
# and otherwise to the next unit row, so that the pool stays full to the end.
# The unchanged C++ files of a row come from the compiler cache when the tests
# have been built first with the same instrumentation.
four_slice=$(awk '$4 == "blr_tb_top" {print $1}' dv/tests.txt)
unit_rows=()
top_rows=()
while read -r id test; do
  if echo "$four_slice" | grep -qx "$test"; then
    top_rows+=("$id $test")
  else
    unit_rows+=("$id $test")
  fi
done <<<"$rows"
pool=${MUTANT_JOBS:-4}
top_cap=${MUTANT_TOP_JOBS:-1}
[ "$pool" -ge 1 ] || pool=1
[ "$top_cap" -ge 1 ] || top_cap=1

: >build/mutants/results.txt
start=$(date +%s)
declare -A is_top=()
declare -A row_of=()
running=0
running_top=0
next_top=0
next_unit=0
while :; do
  # Start rows
  while [ "$running" -lt "$pool" ]; do
    if [ "$next_top" -lt ${#top_rows[@]} ] && [ "$running_top" -lt "$top_cap" ]; then
      row=${top_rows[$next_top]}
      next_top=$((next_top + 1))
      kind=1
    elif [ "$next_unit" -lt ${#unit_rows[@]} ]; then
      row=${unit_rows[$next_unit]}
      next_unit=$((next_unit + 1))
      kind=0
    else
      break
    fi
    # shellcheck disable=SC2086
    bash mutants/run_one.sh $row >"build/mutants/${row%% *}.result" &
    is_top[$!]=$kind
    row_of[$!]=${row%% *}
    running=$((running + 1))
    running_top=$((running_top + kind))
  done
  [ "$running" = 0 ] && break

  # Reap one
  wait -n -p done_pid
  running=$((running - 1))
  running_top=$((running_top - ${is_top[$done_pid]:-0}))
  tee -a build/mutants/results.txt <"build/mutants/${row_of[$done_pid]}.result"
done
echo "mutant rows took $(( $(date +%s) - start )) s"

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
        echo "KNOWN $id (listed in mutants/known_survivors.txt and Bolster-LLC Known Issues)"
      else
        bad=1
      fi
      ;;
  esac
done <build/mutants/results.txt
echo "mutants: $killed killed of $total run"
[ "$bad" = 0 ]
