#!/usr/bin/env bash
# =============================================================================
# lint.sh : Verilator and slang lint of one build
# =============================================================================
# usage: lint.sh FILELIST TOP SETS
set -u
flist=$1
top=$2
sets=$3
cd "$(dirname "$0")/.." || exit 1
out=build/lint/$sets
mkdir -p "$out"
status=0

# Waivers for the whole build, each with its reason:
#   SYNCASYNCNET: assertions sample rst_ni in 'disable iff'; no logic uses the
#                 asynchronous reset synchronously.
waivers="-Wno-SYNCASYNCNET"

if ! verilator --lint-only -Wall $waivers -Irtl/include -DBLR_SETS="$sets" \
    -f "$flist" --top-module "$top" >"$out/verilator.log" 2>&1; then
  cat "$out/verilator.log"
  echo "FAIL lint verilator sets=$sets"
  status=1
else
  echo "PASS lint verilator sets=$sets"
fi

if ! slang --quiet -Irtl/include -DBLR_SETS="$sets" -f "$flist" --top "$top" \
    >"$out/slang.log" 2>&1 || grep -q "warning" "$out/slang.log"; then
  cat "$out/slang.log"
  echo "FAIL lint slang sets=$sets"
  status=1
else
  echo "PASS lint slang sets=$sets"
fi
exit $status
