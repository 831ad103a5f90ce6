#!/usr/bin/env bash
# ==============================================================================
# run.sh
# Runs the SymbiYosys proofs, up to four at a time
# ==============================================================================
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/formal
limit=${FORMAL_TIMEOUT:-900}
mkdir -p "$out"
cd "$root" || exit 1

if ! command -v sby > /dev/null || ! command -v yosys > /dev/null; then
  echo "formal: sby or yosys not found" >&2
  exit 1
fi

# Each line: proof file, task ("-" for none), and the number of assertions
# the proof must hold, so that a property dropped by the front end fails
proofs=(
  "fifo             depth3   5"
  "fifo             depth4   5"
  "ingress_credit   slots8   3"
  "ingress_credit   slots16  3"
  "egress_credit    -        2"
  "ingress_retry    nodes4        6"
  "ingress_retry    nodes4_freed  7"
  "tracker_chain    nodes4        8"
  "tracker_chain    nodes6_bmc    3"
  "mem_wbb          entries2      1"
)

status=0
total_start=$(date +%s)
cores=$(bash dv/scripts/cores.sh)
jobs=${FORMAL_JOBS:-$(( cores < 4 ? cores : 4 ))}

# One proof, its result line written to build/formal/NAME.result
prove() {
  local proof=$1 task=$2 expected=$3
  local name=$proof args=()
  if [ "$task" != "-" ]; then
    name=${proof}_$task
    args=("$task")
  fi
  local log=$out/$name.log
  rm -rf "$out/$name" "$out/$name.result"

  local start code seconds done_line verdict asserts result detail
  start=$(date +%s)
  timeout "$limit" sby -f -d "$out/$name" "formal/$proof.sby" "${args[@]}" > "$log" 2>&1
  code=$?
  seconds=$(( $(date +%s) - start ))

  # sby prints DONE (PASS|FAIL|UNKNOWN|ERROR|TIMEOUT, rc=N) as its last word
  done_line=$(grep -E '\] DONE \(' "$log" | tail -n 1)
  verdict=$(sed -nE 's/.*DONE \(([A-Z]+), rc=[0-9]+\).*/\1/p' <<< "$done_line")
  asserts=$(grep -c 'FLAVOR "assert"' "$out/$name/model/design.il" 2> /dev/null)
  asserts=${asserts:-0}
  if [ "$code" -eq 124 ]; then
    result="timeout"
    detail="over ${limit} s"
  elif [ -z "$verdict" ]; then
    result="error"
    detail="no verdict, see build/formal/$name.log"
  elif [ "$verdict" != "PASS" ] || [ "$code" -ne 0 ]; then
    result="FAIL"
    detail="$verdict $(grep -Eo 'failed assertion [^ ]+|ERROR: [^;]*' "$log" | head -n 1)"
  elif [ "$asserts" -ne "$expected" ]; then
    result="error"
    detail="$asserts assertions read, $expected expected"
  else
    result="pass"
    detail=$(grep -Eo 'engine_[0-9]+ \([^)]*\) returned [A-Za-z]+( for [a-z]+)?|successful proof by k-induction' \
               "$log" | tail -n 1)
  fi
  printf '%-28s %-8s %3d asserts %5d s  %s\n' "$name" "$result" "$asserts" "$seconds" "$detail" \
    > "$out/$name.result"
}

# Arguments, if any, name the proof files to run. Proofs run FORMAL_JOBS at a
# time, and their results are printed in the order of the list.
names=()
for line in "${proofs[@]}"; do
  read -r proof task expected <<< "$line"
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$proof"; then
    continue
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  prove "$proof" "$task" "$expected" &
  if [ "$task" = "-" ]; then names+=("$proof"); else names+=("${proof}_$task"); fi
done
wait

for name in "${names[@]}"; do
  if [ -s "$out/$name.result" ]; then
    cat "$out/$name.result"
    [ "$(awk '{print $2}' "$out/$name.result")" = pass ] || status=1
  else
    printf '%-28s %-8s no result\n' "$name" "error"
    status=1
  fi
done

echo "formal: total $(( $(date +%s) - total_start )) s"
exit $status
