#!/usr/bin/env bash
# ==============================================================================
# run.sh
# Model-checks the Murphi protocol and pipeline models
# ==============================================================================
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/model
limit=300
mkdir -p "$out"

if ! command -v rumur > /dev/null; then
  echo "model: rumur not found (Debian package rumur)" >&2
  exit 1
fi

# Each line: variant, model, constant overrides, then the expected outcome:
# "pass", or the error rumur must report (the rule the review replaced).
variants=(
  "protocol                        protocol -                                        pass"
  "protocol_progress               protocol BUDGET=2,PROGRESS=true                   pass"
  "protocol_old_stash_decline      protocol OLD_STASH_DECLINE=true                   invariant \"data value\" failed"
  "protocol_old_stash_presence     protocol OLD_STASH_PRESENCE=true                  CleanUnique completed without data"
  "protocol_old_wb_early           protocol OLD_WB_EARLY=true                        invariant \"data value\" failed"
  "protocol_old_bi_trackers        protocol BI_ENTRIES=0,TRACKERS=2                  deadlock"
  "protocol_old_one_lane           protocol OLD_ONE_LANE=true,TRACKERS=2             invariant \"resend waits behind a new request\" failed"
  "protocol_old_shared_wait        protocol OLD_SHARED_WAIT=true,TRACKERS=2          RetryAck before the head's own wait ran out"
  "protocol_old_answer_behind      protocol OLD_ANSWER_BEHIND=true,TRACKERS=2        RetryAck before the head's own wait ran out"
  "pipeline                        pipeline -                                        pass"
  "pipeline_old_wbb_release        pipeline OLD_WBB_RELEASE=true                     invariant \"no WBB entry double-booked\" failed"
  "pipeline_old_sf_victim_way      pipeline OLD_SF_VICTIM_WAY=true                   invariant \"no way double-booked\" failed"
  "pipeline_old_bi_dirty_bit       pipeline OLD_BI_DIRTY_BIT=true                    dirty data written into a way with a clear dirty bit"
  "pipeline_old_no_row_forward     pipeline OLD_NO_ROW_FORWARD=true                  pass decided on a stale row"
  "pipeline_old_no_way_forward     pipeline OLD_NO_WAY_FORWARD=true                  invariant \"no way double-booked\" failed"
  "pipeline_old_no_removed_replay  pipeline OLD_NO_REMOVED_REPLAY=true               pass overtakes a BI of its line"
  "pipeline_old_no_victim_replay   pipeline OLD_NO_VICTIM_REPLAY=true                memory read of a line with newer data in the LLC or WBB"
)

status=0

# Arguments, if any, name the variants to run
for line in "${variants[@]}"; do
  read -r name model settings expected <<< "$line"
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$name"; then
    continue
  fi
  source=$out/$name.m
  log=$out/$name.log
  cp "$root/model/$model.m" "$source"

  # constant overrides
  if [ "$settings" != "-" ]; then
    for setting in ${settings//,/ }; do
      key=${setting%%=*}
      value=${setting#*=}
      if ! grep -Eq "^  $key +:" "$source"; then
        printf '%-31s error     constant %s not found\n' "$name" "$key"
        status=1
        continue 2
      fi
      sed -Ei "s/^(  $key +:) *[^;]*;/\1 $value;/" "$source"
    done
  fi

  # generate and build the verifier
  if ! rumur --threads 1 --deadlock-detection stuck --colour off \
         --output "$out/$name.c" "$source" > "$log" 2>&1 \
     || ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >> "$log" 2>&1; then
    printf '%-31s error     build failed, see %s\n' "$name" "$log"
    status=1
    continue
  fi

  # run under the time limit
  start=$(date +%s)
  timeout "$limit" "$out/$name" >> "$log" 2>&1
  code=$?
  seconds=$(( $(date +%s) - start ))

  states=$(sed -nE 's/^[[:space:]]*([0-9]+) states, [0-9]+ rules fired.*/\1/p' "$log" | tail -n 1)
  found=$(sed -n '/error trace for the error:/{n;n;p;q}' "$log" | sed -E 's/^[[:space:]]+//; s/^Assertion failed: [^ ]+: //')

  if [ "$code" -eq 124 ]; then
    result="timeout"
    detail="over ${limit} s"
  elif [ -z "$states" ]; then
    result="error"
    detail="unparsed output, see $log"
  elif [ "$expected" = "pass" ]; then
    uncovered=$(sed -nE 's/^[[:space:]]*cover (".*") not hit$/\1/p' "$log" | paste -sd, -)
    if [ "$code" -eq 0 ] && grep -q "No error found" "$log" && [ -z "$uncovered" ]; then
      result="pass"
      detail=""
    elif [ -n "$uncovered" ]; then
      result="FAIL"
      detail="cover never hit: $uncovered"
    else
      result="FAIL"
      detail="${found:-exit code $code}"
    fi
  elif [ "$code" -ne 0 ] && [ "$found" = "$expected" ]; then
    result="pass"
    detail="counterexample as expected: $found"
  elif [ "$code" -eq 0 ]; then
    result="FAIL"
    detail="expected counterexample not found: $expected"
  else
    result="FAIL"
    detail="expected $expected, found ${found:-exit code $code}"
  fi

  [ "$result" = "pass" ] || status=1
  printf '%-31s %-8s %9s states %4d s  %s\n' "$name" "$result" "${states:-?}" "$seconds" "$detail"
done

exit $status
