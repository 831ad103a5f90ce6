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

# Each list has its own results and coverage data, so that make test-full
# leaves those of make test in place.
tag=$(basename "$list" .txt)
out=build/suite/$tag
cov=build/cov/$tag
rm -rf "$out"
mkdir -p "$out/results"
export out

# With SIM_COVERAGE=1 every test runs on a build instrumented for coverage and
# writes its own data file, which make coverage merges.
sim_root=build/sim
if [ "${SIM_COVERAGE:-0}" = 1 ]; then
  sim_root=build/simcov
  rm -rf "$cov/data" "$cov/suite.done"
  mkdir -p "$cov/data"
fi
export sim_root cov

grep -v '^\s*#' "$list" | grep -v '^\s*$' >"$out/tests"
if [ ! -s "$out/tests" ]; then
  echo "FAIL no tests listed in $list"
  exit 1
fi

# Build each simulation once. The builds share one pool of JOBS jobs through
# make's jobserver: each build holds one job while it verilates, and its
# compile takes every job that is free. The models with the most tests start
# first, because they are the largest, so that the small builds beside them
# finish early and leave the largest compile the whole pool. BUILD_JOBS, when
# set, gives each build its own fixed count instead.
awk '{print $2, $3, $4}' "$out/tests" | sort | uniq -c | sort -s -k1,1nr |
  awk '{print $2, $3, $4}' >"$out/builds"
{
  echo "all:"
  index=0
  while read -r key flist top; do
    echo "all: build$index"
    echo "build$index:"
    printf '\t+@bash dv/scripts/build_sim.sh %s %s %s\n' "$key" "$flist" "$top"
    index=$((index + 1))
  done <"$out/builds"
  echo ".PHONY: all $(seq -f 'build%g' -s ' ' 0 $((index - 1)))"
} >"$out/builds.mk"
build_start=$(date +%s)
build_fail=0
make -k -j "$jobs" -f "$out/builds.mk" all 2>&1 | tee "$out/build.log"
[ "${PIPESTATUS[0]}" = 0 ] || build_fail=1
grep -q "^FAIL build" "$out/build.log" && build_fail=1
echo "builds took $(( $(date +%s) - build_start )) s"

# Run
run_one() {
  name=$1 key=$2 top=$4 seed=$5
  shift 5
  bin=$sim_root/$key/V$top
  log=$out/results/$name.log
  cov_args=()
  [ "$sim_root" = build/simcov ] && cov_args=(+verilator+coverage+file+"$cov/data/$name.dat")
  if [ ! -x "$bin" ]; then
    echo "FAIL" >"$out/results/$name.status"
    echo "FAIL $name (no binary)"
    return
  fi
  test_start=$(date +%s)
  if timeout "${TEST_TIMEOUT:-900}" "$bin" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +seed="$seed" "${cov_args[@]}" "$@" >"$log" 2>&1 && grep -q "TEST PASSED" "$log"; then
    echo "PASS" >"$out/results/$name.status"
    echo "PASS $name ($(( $(date +%s) - test_start )) s) $(grep -h '^RESULT' "$log" | head -5 | tr '\n' ' ')"
  else
    echo "FAIL" >"$out/results/$name.status"
    echo "FAIL $name ($(( $(date +%s) - test_start )) s, log $out/results/$name.log)"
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

[ "$sim_root" = build/simcov ] && cp "$out/tests" "$cov/suite.done"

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
[ -n "$known" ] && echo "known failures, listed in Bolster-LLC Known Issues:$known"
[ -n "$unexpected" ] && echo "unexpected failures:$unexpected"
[ "$build_fail" = 1 ] && echo "a simulation build failed"
echo "$passed passed, $failed failed"
[ "$failed" = 0 ] && [ "$build_fail" = 0 ]
