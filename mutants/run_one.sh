#!/usr/bin/env bash
# =============================================================================
# run_one.sh : run one mutant against its catching test
# =============================================================================
# usage: run_one.sh ID TEST   (prints exactly one result line)
set -u
cd "$(dirname "$0")/.." || exit 1
id=$1
test=$2
start=$(date +%s)
copy=build/mutants/$id
rm -rf "$copy"
mkdir -p "$copy"
cp -r rtl dv formal "$copy/"

if ! python3 mutants/apply.py "$id" "$copy"; then
  echo "GONE $id (line changed since the draw)"
  exit 0
fi
spec=$(grep -E "^$test\s" dv/tests.txt | head -1)
if [ -z "$spec" ]; then
  echo "NOTEST $id ($test is not in dv/tests.txt)"
  exit 0
fi
read -r _ key flist top seed plusargs <<<"$spec"
# Same instrumentation as make test, so that the unchanged C++ files of the
# copy come from the compiler cache
sim_root=build/sim
cov_args=()
if [ "${SIM_COVERAGE:-0}" = 1 ]; then
  sim_root=build/simcov
  cov_args=(+verilator+coverage+file+"$copy/coverage.dat")
fi
if ! (cd "$copy" && BUILD_JOBS=${MUTANT_BUILD_JOBS:-2} bash dv/scripts/build_sim.sh "$key" "$flist" "$top" >/dev/null); then
  echo "BUILD-ERROR $id (not a kill, $(( $(date +%s) - start )) s)"
  exit 0
fi

log=$copy/run.log
# shellcheck disable=SC2086
timeout "${MUTANT_TIMEOUT:-900}" "$copy/$sim_root/$key/V$top" +verilator+rand+reset+2 \
  +verilator+seed+"$seed" +seed="$seed" "${cov_args[@]}" $plusargs >"$log" 2>&1
rc=$?
rm -rf "$copy/$sim_root"
if [ $rc = 124 ]; then
  echo "TIMEOUT $id (wall clock, not a kill, $(( $(date +%s) - start )) s)"
elif [ $rc != 0 ] || ! grep -q "TEST PASSED" "$log"; then
  echo "KILLED $id by $test ($(( $(date +%s) - start )) s)"
else
  echo "SURVIVED $id ($test passed, $(( $(date +%s) - start )) s)"
fi
