#!/usr/bin/env bash
# =============================================================================
# run_suite.sh : build and run every listed test
# =============================================================================
# usage: run_suite.sh TESTLIST JOBS [NEGATIVE_LIST...]
# TESTLIST lines: NAME BUILD FILELIST TOP SEED [PLUSARG...]; '#' starts a comment.
# A test named in dv/known_failures.txt may fail without failing the suite.
set -u
list=$1
jobs=${2:-2}
shift 2
negative_lists=("$@")
cd "$(dirname "$0")/../.." || exit 1
out=build/suite
rm -rf "$out"
mkdir -p "$out/results"

# With SIM_COVERAGE=1 every test runs on a build instrumented for coverage and
# writes its own data file, which make coverage merges.
sim_root=build/sim
if [ "${SIM_COVERAGE:-0}" = 1 ]; then
  sim_root=build/simcov
  rm -rf build/cov/data build/cov/suite.done
  mkdir -p build/cov/data
fi
export sim_root

grep -v '^\s*#' "$list" | grep -v '^\s*$' >"$out/tests"
if [ ! -s "$out/tests" ]; then
  echo "FAIL no tests listed in $list"
  exit 1
fi

# Build each simulation once, the four-slice models first because they take
# longest. BUILD_PARALLEL builds run at a time, each compiling BUILD_JOBS files.
build_parallel=${BUILD_PARALLEL:-3}
build_jobs=${BUILD_JOBS:-$(( jobs / 2 > 0 ? jobs / 2 : 1 ))}
awk '{print $2, $3, $4}' "$out/tests" | sort -u |
  awk '{print ($3 == "blr_tb_top" ? 0 : 1), $0}' | sort -s -k1,1n | cut -d' ' -f2- >"$out/builds"
build_start=$(date +%s)
build_fail=0
while read -r key flist top; do
  echo "$key $flist $top"
done <"$out/builds" | BUILD_JOBS=$build_jobs xargs -P "$build_parallel" -L 1 bash -c \
  'bash dv/scripts/build_sim.sh "$0" "$1" "$2"' | tee "$out/build.log"
grep -q "^FAIL build" "$out/build.log" && build_fail=1
echo "builds took $(( $(date +%s) - build_start )) s"

# Run
run_one() {
  name=$1 key=$2 top=$4 seed=$5
  shift 5
  bin=$sim_root/$key/V$top
  log=build/suite/results/$name.log
  cov_args=()
  [ "$sim_root" = build/simcov ] && cov_args=(+verilator+coverage+file+build/cov/data/"$name".dat)
  if [ ! -x "$bin" ]; then
    echo "FAIL" >"build/suite/results/$name.status"
    echo "FAIL $name (no binary)"
    return
  fi
  test_start=$(date +%s)
  if timeout "${TEST_TIMEOUT:-900}" "$bin" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +seed="$seed" "${cov_args[@]}" "$@" >"$log" 2>&1 && grep -q "TEST PASSED" "$log"; then
    echo "PASS" >"build/suite/results/$name.status"
    echo "PASS $name ($(( $(date +%s) - test_start )) s) $(grep -h '^RESULT' "$log" | head -5 | tr '\n' ' ')"
  else
    echo "FAIL" >"build/suite/results/$name.status"
    echo "FAIL $name ($(( $(date +%s) - test_start )) s, log build/suite/results/$name.log)"
    tail -n 15 "$log" | sed 's/^/    /'
  fi
}
export -f run_one
# The four-slice tests start first, because they run longest, so that no long
# test is left running alone at the end.
awk '{print ($4 == "blr_tb_top" ? 0 : 1), $0}' "$out/tests" | sort -s -k1,1n | cut -d' ' -f2- >"$out/order"
run_start=$(date +%s)
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <"$out/order"
echo "tests took $(( $(date +%s) - run_start )) s"

[ "$sim_root" = build/simcov ] && cp "$out/tests" build/cov/suite.done

# Tests that must stop on a named assertion
passed=0
failed=0
for negative in "${negative_lists[@]}"; do
  SIM_COVERAGE=0 bash dv/unit/common/expect_fail.sh "$negative" | tee "$out/negative.log" | grep -v "passed, .* failed$"
  counts=$(grep -E "^[0-9]+ passed, [0-9]+ failed$" "$out/negative.log" | tail -1)
  if [ -z "$counts" ]; then
    echo "FAIL negative list $negative gave no result"
    failed=$((failed + 1))
    continue
  fi
  set -- $counts
  passed=$((passed + $1))
  failed=$((failed + $3))
done

# Summary
known=""
unexpected=""
while read -r name _; do
  status=$(cat "$out/results/$name.status" 2>/dev/null || echo FAIL)
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
  elif grep -q "^$name\b" dv/known_failures.txt 2>/dev/null; then
    known="$known $name"
  else
    failed=$((failed + 1))
    unexpected="$unexpected $name"
  fi
done <"$out/tests"
[ -n "$known" ] && echo "known failures, listed in doc/known_issues.rst:$known"
[ -n "$unexpected" ] && echo "unexpected failures:$unexpected"
[ "$build_fail" = 1 ] && echo "a simulation build failed"
echo "$passed passed, $failed failed"
[ "$failed" = 0 ] && [ "$build_fail" = 0 ]
