#!/usr/bin/env bash
# =============================================================================
# run_test.sh : build and run one Verilator test
# =============================================================================
# usage: run_test.sh NAME FILELIST TOP [SEED] [PLUSARG...]
# A test passes only when it prints "TEST PASSED" and exits 0.
set -u
name=$1
flist=$2
top=$3
seed=${4:-1}
shift 4 2>/dev/null || shift $#
cd "$(dirname "$0")/../.." || exit 1
sim_root=build/sim
cov_args=()
if [ "${SIM_COVERAGE:-0}" = 1 ]; then
  sim_root=build/simcov
  cov_args=(+verilator+coverage+file+"$sim_root/$name/coverage.dat")
fi
bash dv/scripts/build_sim.sh "$name" "$flist" "$top" >/dev/null || {
  tail -n 30 "$sim_root/$name/build.log"
  echo "FAIL $name (build)"
  exit 1
}
log=$sim_root/$name/run.log
if timeout "${TEST_TIMEOUT:-600}" "$sim_root/$name/V$top" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" +seed="$seed" "${cov_args[@]}" "$@" >"$log" 2>&1 && grep -q "TEST PASSED" "$log"; then
  echo "PASS $name"
  exit 0
fi
tail -n 30 "$log"
echo "FAIL $name"
exit 1
