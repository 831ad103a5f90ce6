#!/usr/bin/env bash
# =============================================================================
# run_one.sh : run one mutant against its catching test
# =============================================================================
# usage: run_one.sh ID TEST   (prints exactly one result line)
set -u
cd "$(dirname "$0")/.." || exit 1
id=$1
test=$2
copy=build/mutants/$id
rm -rf "$copy"
mkdir -p "$copy"
cp -r rtl dv "$copy/"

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
if ! (cd "$copy" && BUILD_JOBS=2 bash dv/scripts/build_sim.sh "$key" "$flist" "$top" >/dev/null); then
  echo "BUILD-ERROR $id (not a kill)"
  exit 0
fi

log=$copy/run.log
# shellcheck disable=SC2086
timeout "${MUTANT_TIMEOUT:-900}" "$copy/build/sim/$key/V$top" +verilator+rand+reset+2 \
  +verilator+seed+"$seed" +seed="$seed" $plusargs >"$log" 2>&1
rc=$?
rm -rf "$copy/build/sim"
if [ $rc = 124 ]; then
  echo "TIMEOUT $id (wall clock, not a kill)"
elif [ $rc != 0 ] || ! grep -q "TEST PASSED" "$log"; then
  echo "KILLED $id by $test"
else
  echo "SURVIVED $id ($test passed)"
fi
