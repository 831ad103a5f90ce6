#!/usr/bin/env bash
# =============================================================================
# gate.sh : gate-level runs of the synthesized 256-set slice
# =============================================================================
# usage: gate.sh [TEST]   (default smoke)
set -u -o pipefail
test=${1:-smoke}
cd "$(dirname "$0")/../.." || exit 1
root=$(pwd)
out=build/gate
mkdir -p "$out"
export TMPDIR=/tmp
netlist=build/synth/blr_slice_256/results/asap7/blr_slice_256/base/1_2_yosys.v
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell

for tool in iverilog vvp verilator python3; do
  command -v "$tool" >/dev/null || { echo "FAIL gate: missing tool $tool"; exit 1; }
done
if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$cells" ]; then
  echo "FAIL gate: no ASAP7 cell models in the flow"
  exit 1
fi
for file in dv/tb/blr_tb_top.sv dv/top.f rtl/top/blr_slice.sv dv/unit/common/tb_macro_models.sv \
    "$cells/empty.v"; do
  [ -s "$file" ] || { echo "FAIL gate: missing $file"; exit 1; }
done

# ============================================================================
# Netlist
# ============================================================================
# The 256-set slice is synthesized when no netlist exists. Its timing result
# does not stop the gate-level runs, so synth.sh's status is not checked here.
if [ ! -s "$netlist" ]; then
  bash syn/synth.sh blr_slice 256
fi
if [ ! -s "$netlist" ]; then
  echo "FAIL gate: no 256-set netlist"
  exit 1
fi
python3 syn/gate/netlist.py "$netlist" "$out/blr_slice_gl.v" "$out/tb_gate_reset.v" || exit 1
models=$(ls "$cells"/*RVT*.v "$cells"/empty.v) || { echo "FAIL gate: no RVT cell models"; exit 1; }
status=0

# ============================================================================
# Reset from X in Icarus
# ============================================================================
echo "gate: Icarus reset check of the netlist"
if iverilog -g2012 -o "$out/reset.vvp" -s tb_gate_reset \
     "$out/tb_gate_reset.v" "$out/blr_slice_gl.v" $models dv/unit/common/tb_macro_models.sv \
     >"$out/reset_build.log" 2>&1 &&
   timeout "${GATE_TIMEOUT:-3600}" vvp -n "$out/reset.vvp" >"$out/reset.log" 2>&1 &&
   grep -q "TEST PASSED" "$out/reset.log"; then
  grep "^checked" "$out/reset.log"
  echo "PASS gate reset"
else
  tail -n 20 "$out/reset_build.log" "$out/reset.log" 2>/dev/null
  echo "FAIL gate reset"
  status=1
fi

# ============================================================================
# Four-slice test with slice 0 as the netlist
# ============================================================================
# The testbench and the slice selector are derived from the RTL testbench and
# the slice's port list, so they follow both.
sed 's/^    blr_slice u_slice ($/    blr_slice_select #(.GATE(s == 0)) u_slice (/' \
  dv/tb/blr_tb_top.sv >"$out/blr_tb_top.sv"
if [ "$(grep -c "blr_slice_select" "$out/blr_tb_top.sv")" != 1 ]; then
  echo "FAIL gate: no single slice instance in dv/tb/blr_tb_top.sv"
  exit 1
fi
awk '
  /^module blr_slice$/ { print "module blr_slice_select"; header = 1; next }
  header && /^  import / { print; print "#(\n    parameter bit GATE = 1'"'"'b0\n)"; next }
  header && /^\);$/ { print; exit }
  header { print }
' rtl/top/blr_slice.sv >"$out/blr_slice_select.sv"
cat >>"$out/blr_slice_select.sv" <<'SV'

  if (GATE) begin : g_gate
    gl_blr_slice u_slice (.*);
  end else begin : g_rtl
    blr_slice u_slice (.*);
  end

endmodule
SV
{
  echo "+define+BLR_SETS=256"
  sed "s#^dv/tb/blr_tb_top.sv#$out/blr_tb_top.sv#" dv/top.f
  echo "$out/blr_slice_select.sv"
  echo "$out/blr_slice_gl.v"
  echo "dv/unit/common/tb_macro_models.sv"
  for m in $models; do echo "$m"; done
} >"$out/gate.f"
if ! grep -qx "$out/blr_tb_top.sv" "$out/gate.f" || ! grep -q "^module blr_slice_select" "$out/blr_slice_select.sv"; then
  echo "FAIL gate: testbench or slice selector not derived"
  exit 1
fi

echo "gate: four-slice $test with slice 0 as the netlist (Verilator)"
if VFLAGS="-Wno-UNOPTFLAT -Wno-MULTIDRIVEN ${VFLAGS:-}" bash dv/scripts/build_sim.sh gate "$out/gate.f" blr_tb_top; then
  log=$out/$test.log
  if timeout "${GATE_TIMEOUT:-3600}" build/sim/gate/Vblr_tb_top +verilator+rand+reset+2 \
       +verilator+seed+1 +seed=1 +test="$test" >"$log" 2>&1 && grep -q "TEST PASSED" "$log"; then
    echo "PASS gate $test"
  else
    tail -n 20 "$log"
    echo "FAIL gate $test"
    status=1
  fi
else
  echo "FAIL gate: four-slice build"
  status=1
fi
exit $status
