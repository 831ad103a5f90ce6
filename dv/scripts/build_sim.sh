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
obj=build/sim/$key
mkdir -p "$obj"

# Compiler cache
if [ -z "${OBJCACHE+x}" ] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
fi

# Verilate, then compile in a separate step so that Verilator's memory is freed
# before the C++ compiler starts.
if verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-initial unique --x-assign unique \
    -Irtl/include -Idv/include -f "$flist" --top-module "$top" \
    -Mdir "$obj" -o "V$top" --output-groups 0 ${VFLAGS:-} \
    >"$obj/build.log" 2>&1 &&
  make -C "$obj" -f "V$top.mk" -j "${BUILD_JOBS:-2}" >>"$obj/build.log" 2>&1; then
  echo "BUILT $key"
  exit 0
fi
tail -n 30 "$obj/build.log"
echo "FAIL build $key"
exit 1
