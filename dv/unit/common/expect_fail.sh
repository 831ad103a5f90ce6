#!/usr/bin/env bash
# =============================================================================
# expect_fail.sh : run tests that must stop on a named assertion
# =============================================================================
# usage: expect_fail.sh LIST
# LIST lines: NAME BUILD FILELIST TOP SEED ASSERTION [PLUSARG...]; '#' starts a
# comment. A test passes only if the simulation exits nonzero, printed its
# violation marker, and the first error after the marker is the assertion.
set -u
list=$1
cd "$(dirname "$0")/../../.." || exit 1
failed=0
count=0

while read -r name key flist top seed assertion plusargs; do
  case "$name" in '' | \#*) continue ;; esac
  count=$((count + 1))
  if ! bash dv/scripts/build_sim.sh "$key" "$flist" "$top" >/dev/null; then
    echo "FAIL $name (build, log build/sim/$key/build.log)"
    failed=$((failed + 1))
    continue
  fi
  log=build/sim/$key/$name.log
  # shellcheck disable=SC2086
  timeout "${TEST_TIMEOUT:-300}" "build/sim/$key/V$top" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" +seed="$seed" $plusargs >"$log" 2>&1
  status=$?
  marker=$(grep -n -m1 "VIOLATION DRIVEN" "$log" | cut -d: -f1)
  first_error=$(grep -n -m1 -E "%Error|%Fatal" "$log")
  error_line=${first_error%%:*}
  reason=""
  if [ "$status" -eq 0 ] || [ "$status" -eq 124 ]; then
    reason="exit status $status"
  elif grep -q "TEST PASSED" "$log"; then
    reason="printed TEST PASSED"
  elif [ -z "$marker" ]; then
    reason="no violation marker"
  elif [ -z "$first_error" ] || [ "$error_line" -lt "$marker" ]; then
    reason="error before the violation"
  elif ! grep -q "assertion $assertion failed" <<<"$first_error"; then
    reason="first error is not $assertion"
  fi
  if [ -n "$reason" ]; then
    echo "FAIL $name ($reason, log $log)"
    failed=$((failed + 1))
  else
    echo "PASS $name"
  fi
done <"$list"

if [ "$count" -eq 0 ]; then
  echo "FAIL no tests listed in $list"
  exit 1
fi
echo "$((count - failed)) passed, $failed failed"
[ "$failed" -eq 0 ]
