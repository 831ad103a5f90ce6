#!/usr/bin/env bash
# =============================================================================
# build_sim.sh : build one Verilator simulation binary
# =============================================================================
# usage: build_sim.sh KEY FILELIST TOP
set -u
key=$1
flist=$2
top=$3
cd "$(dirname "$0")/../.." || exit 1
# Builds instrumented for line, branch and user coverage sit apart from plain ones
if [ "${SIM_COVERAGE:-0}" = 1 ]; then
  obj=build/simcov/$key
  cov_flags="--coverage-line --coverage-user"
else
  obj=build/sim/$key
  cov_flags=""
fi
# A build that was cut short can leave a broken precompiled header, so the
# folder starts afresh unless the last build in it finished
[ -f "$obj/built" ] || rm -rf "$obj"
rm -f "$obj/built"
mkdir -p "$obj"

# The four-slice, tracker and tag-pipeline models run for minutes, so they are
# compiled at -O1, which builds faster than Verilator's -Os and ran the tracker
# testbench faster too. The other unit tests run for seconds, and their models
# are compiled at -O0 to save compile time. SIM_OPT overrides both. The test
# classes of the four-slice models are compiled without optimization all the
# same (test_classes.mk), which halves their compile time and left the run time
# of the tests unchanged. The testbench packages stay at -O1, because with them
# at -O0 the tests ran up to 10 % slower.
mk_extra=()
case $key in
  top | top256)
    opt=${SIM_OPT:--O1}
    mk_extra=(-f "$PWD/dv/scripts/test_classes.mk")
    ;;
  tracker | tagpipe) opt=${SIM_OPT:--O1} ;;
  *) opt=${SIM_OPT:--O0} ;;
esac

# Compiler cache
if [ -z "${OBJCACHE+x}" ] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
fi

# Under the jobserver of run_suite.sh the compile takes its jobs from the shared
# pool, unless BUILD_JOBS fixes the count.
if [ -z "${BUILD_JOBS:-}" ] && [[ "${MAKEFLAGS:-}" == *jobserver* ]]; then
  jobs_arg=()
else
  jobs_arg=(-j "${BUILD_JOBS:-2}")
fi

# Verilate, then compile in a separate step so that Verilator's memory is freed
# before the C++ compiler starts.
start=$(date +%s)
if verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-initial unique --x-assign unique \
    -Irtl/include -Idv/include -f "$flist" --top-module "$top" \
    -Mdir "$obj" -o "V$top" --output-groups 0 $cov_flags ${VFLAGS:-} \
    >"$obj/build.log" 2>&1 &&
  verilated=$(date +%s) &&
  make -C "$obj" -f "V$top.mk" "${mk_extra[@]}" "${jobs_arg[@]}" OPT_FAST="$opt" >>"$obj/build.log" 2>&1; then
  now=$(date +%s)
  touch "$obj/built"
  echo "BUILT $key ($(( now - start )) s: verilate $(( verilated - start )) s, compile $(( now - verilated )) s)"
  exit 0
fi
tail -n 30 "$obj/build.log"
echo "FAIL build $key"
exit 1
