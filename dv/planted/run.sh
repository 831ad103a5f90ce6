#!/usr/bin/env bash
# =============================================================================
# run.sh : run one planted fault against one test
# =============================================================================
# usage: run.sh FAULT TEST   (prints exactly one result line)
set -u
cd "$(dirname "$0")/../.." || exit 1
fault=$1
test=$2
patch_file=dv/planted/$fault.patch
start=$(date +%s)

spec=$(grep -E "^$test\s" dv/tests.txt | head -1)
if [ -z "$spec" ]; then
  echo "NOTEST $fault ($test is not in dv/tests.txt)"
  exit 1
fi
read -r _ key flist top seed plusargs <<<"$spec"

# Copy of the tree with the fault applied
copy=build/planted/$fault
mkdir -p "$copy"
rm -rf "$copy/rtl" "$copy/dv" "$copy/formal"
cp -r rtl dv formal "$copy/"
if ! (cd "$copy" && patch -s -p1 --no-backup-if-mismatch <"../../../$patch_file"); then
  echo "NOPATCH $fault ($patch_file does not apply)"
  exit 1
fi

# Same instrumentation as make test, so that the unchanged C++ files come
# from the compiler cache
sim_root=build/sim
if [ "${SIM_COVERAGE:-0}" = 1 ]; then
  sim_root=build/simcov
fi
if ! (cd "$copy" && BUILD_JOBS=${BUILD_JOBS:-2} bash dv/scripts/build_sim.sh "$key" "$flist" "$top" >/dev/null); then
  echo "BUILD-ERROR $fault (not a kill, $(($(date +%s) - start)) s)"
  exit 1
fi

# Run
log=$copy/$test.log
# shellcheck disable=SC2086
timeout "${PLANTED_TIMEOUT:-1800}" "$copy/$sim_root/$key/V$top" +verilator+rand+reset+2 \
  +verilator+seed+"$seed" +seed="$seed" $plusargs >"$log" 2>&1
rc=$?
first=$(grep -m1 -E "^ERROR|Assertion failed|%Error" "$log")
if [ $rc = 124 ]; then
  echo "TIMEOUT $fault $test (wall clock, not a kill, $(($(date +%s) - start)) s)"
  exit 1
elif [ $rc != 0 ] || ! grep -q "TEST PASSED" "$log"; then
  echo "KILLED $fault by $test seed $seed: ${first:-exit code $rc}"
else
  echo "SURVIVED $fault ($test seed $seed passed, $(($(date +%s) - start)) s)"
  exit 1
fi
