#!/usr/bin/env bash
# =============================================================================
# pnr.sh : ASAP7 layout of one unit through the OpenROAD flow
# =============================================================================
# usage: pnr.sh TOP [SETS]   (default 256 sets)
set -u
top=${1:?usage: pnr.sh TOP [SETS]}
sets=${2:-256}
cd "$(dirname "$0")/.." || exit 1
root=$(pwd)
export TMPDIR=/tmp
case "${TERM:-dumb}" in dumb) export TERM=xterm ;; esac

# A unit over 40,000 cells at 256 sets is laid out at reduced values of its
# own parameters, given as name value pairs in PNR_PARAMS (for example
# "QUEUE_DEPTH 4"), or of the package sizes in PNR_DEFINES (for example
# "BLR_TRACKERS=48"). Both also name the run.
params=${PNR_PARAMS:-}
defines=${PNR_DEFINES:-}
suffix=$(echo "$params $defines" | tr -s ' =' '__' | sed 's/^_//; s/_$//')

name=${top}_$sets${suffix:+_$suffix}
work=$root/build/pnr/$name
results=$work/results/asap7/$name/base
mkdir -p "$work"

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FAIL pnr: FLOW_HOME does not point at the OpenROAD flow"
  exit 1
fi
for tool in yosys openroad python3; do
  command -v "$tool" >/dev/null || { echo "FAIL pnr: missing tool $tool"; exit 1; }
done

expand() {
  while read -r entry rest; do
    case "$entry" in
      "" | "#"* | "//"*) ;;
      -f) expand "$rest" ;;
      *) echo "$root/$entry" ;;
    esac
  done <"$1"
}
files=$(expand rtl/blr_slice.f | tr '\n' ' ')

flow=(make -C "$FLOW_HOME" --no-print-directory
  DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
  SYN_TOP="$top" SYN_NAME="$name" SYN_SETS="$sets" SYN_ROOT="$root" SYN_FILES="$files"
  SYN_PNR=1 SYN_PARAMS="$params" SYN_DEFINES="$defines" NUM_CORES="${NUM_CORES:-4}")

# Synthesis
if [ "${PNR_SYNTH_ONLY:-0}" = 1 ]; then
  echo "synthesizing $top at $sets sets for layout in build/pnr/$name"
else
  echo "laying out $top at $sets sets in build/pnr/$name"
fi
if ! "${flow[@]}" synth >"$work/flow.log" 2>&1; then
  grep -E "ERROR|Error" "$work/flow.log" | head -20
  tail -n 20 "$work/flow.log"
  echo "FAIL pnr: synthesis of $top"
  exit 1
fi

# Die size for the pin count
# The pin placer finds about ten positions per micrometre of die edge (two
# tracks of M4 or M5). A unit with many ports, such as the registers, would
# not fit its pins on a die sized for 40 % utilization, so the utilization is
# lowered until the pins fill about 90 % of the edge. A larger die is avoided,
# because the detailed router's memory grows with the die area.
if ! util=$(python3 - "$results/1_2_yosys.v" "$work/reports/asap7/$name/base/synth_stat.txt" \
    "$top" <<'PY'
import re
import sys

netlist, stat, top = sys.argv[1:]
text = open(netlist).read()
start = re.search(rf"^module {re.escape(top)}\(", text, re.M)
if not start:
    sys.exit(f"no module {top} in the netlist")
body = text[start.start():text.index("endmodule", start.start())]
pins = 0
for high, low in re.findall(r"^\s*(?:input|output)\s+(?:\[(\d+):(\d+)\]\s+)?\S+\s*;", body, re.M):
    pins += abs(int(high) - int(low)) + 1 if high else 1
area = re.search(rf"Chip area for module '\\{re.escape(top)}': ([\d.]+)", open(stat).read())
if not pins or not area:
    sys.exit("no pin count or cell area")
side = max(pins / 9.0 / 4.0 - 2 * 2, 1.0)
util = min(40.0, 100.0 * float(area.group(1)) / (side * side))
print(f"{util:.1f} {pins}")
PY
); then
  echo "FAIL pnr: no pin count or cell area after synthesis"
  exit 1
fi
pins=${util#* }
util=${util% *}
echo "$pins pins, core utilization $util %"
flow+=(CORE_UTILIZATION="$util")

# Cell count of the flat netlist, which is the one that is placed
stat=$work/reports/asap7/$name/base/synth_stat.txt
if ! cells=$(python3 - "$stat" "$top" <<'PY'
import re
import sys

stat, top = sys.argv[1:]
blocks = re.split(r"^=== (.+?) ===$", open(stat).read(), flags=re.M)
body = dict(zip(blocks[1::2], blocks[2::2])).get(top)
if body is None:
    sys.exit(f"no block for {top} in {stat}")
total = re.search(r"^\s*(\d+)\s+(?:\S+\s+)?cells$", body, re.M)
kinds = re.findall(r"^\s*(\d+)\s+(?:\S+\s+)?(\S+)$", body, re.M)
if not total or not kinds:
    sys.exit(f"no cell count for {top} in {stat}")
if re.search(r"^\s*\d+\s+(?:\S+\s+)?submodules$", body, re.M):
    sys.exit(f"{top} kept submodules, so the netlist is not flat")
flops = sum(int(n) for n, kind in kinds if re.match(r"(ASYNC_DFF|DFF|SDF)", kind))
macros = sum(int(n) for n, kind in kinds if kind.startswith("fake"))
print(f"{int(total.group(1)):,} cells, {flops:,} flops, {macros} macros after synthesis")
PY
); then
  echo "$cells"
  echo "FAIL pnr: no cell count after synthesis"
  exit 1
fi
echo "$cells"
if [ "${PNR_SYNTH_ONLY:-0}" = 1 ]; then
  echo "synthesis only, no layout"
  exit 0
fi

# Layout to the final report
if ! "${flow[@]}" finish >>"$work/flow.log" 2>&1; then
  grep -E "ERROR|Error" "$work/flow.log" | head -20
  tail -n 20 "$work/flow.log"
  echo "FAIL pnr: flow of $top"
  exit 1
fi

# Timing per corner on the routed design with its parasitics
# The platform already appends the macro libraries, so each file is read once
libs_of() {
  "${flow[@]}" "print-$1" 2>/dev/null | sed -n "s/^$1: //p" | tr ' ' '\n' | awk 'NF && !seen[$0]++' |
    tr '\n' ' '
}
wc_libs=$(libs_of WC_LIB_FILES)
bc_libs=$(libs_of BC_LIB_FILES)
if [ -z "$wc_libs" ] || [ -z "$bc_libs" ]; then
  echo "FAIL pnr: no liberty files per corner from the flow"
  exit 1
fi
PNR_WC_LIBS="$wc_libs" PNR_BC_LIBS="$bc_libs" PNR_RESULTS="$results" \
  openroad -no_init -no_splash -exit syn/pnr_sta.tcl >"$work/corners.rpt" 2>&1
python3 syn/pnr_report.py build/pnr "$name"
