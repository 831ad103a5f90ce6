#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration and structural checks
# =============================================================================
# usage: elab.sh FILELIST TOP SETS
set -u
flist=$1
top=$2
sets=$3
cd "$(dirname "$0")/.." || exit 1
out=build/elab/$sets
mkdir -p "$out"
export TMPDIR=/tmp

macros=""
for f in syn/macros/*.v; do
  [ -e "$f" ] && macros="$macros read_verilog -lib $f;"
done

# Latches are illegal everywhere: the clock gate is a library cell in this view.
script="$macros
read_slang -DSYNTHESIS -DBLR_NO_SVA -DBLR_SETS=$sets -Irtl/include -f $flist --top $top;
hierarchy -check -top $top;
proc;
flatten;
opt_clean;
check -assert;
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
stat"

if yosys -q -l "$out/yosys.log" -p "$script" >/dev/null 2>&1; then
  echo "PASS elab sets=$sets"
  exit 0
fi
grep -E "ERROR|Warning|error" "$out/yosys.log" | head -40
echo "FAIL elab sets=$sets"
exit 1
