#!/usr/bin/env bash
# =============================================================================
# prove.sh : mutant equivalence proof of one module
# =============================================================================
# usage: prove.sh ID   (prints PROVED, FAILED or UNDECIDED; exits 0 only on PROVED)
# The row is a deliberate test bug, applied only to a copy under build/proofs.
set -u
cd "$(dirname "$0")/../.." || exit 1
export TMPDIR=/tmp

id=${1:-}
out=build/proofs/$id
slice=rtl/blr_slice.f

undecided() {
  echo "UNDECIDED $id ($1)"
  exit 1
}

[ -n "$id" ] || undecided "no row given"
command -v sby >/dev/null || undecided "sby not on PATH"
command -v yosys >/dev/null || undecided "yosys not on PATH"

file=$(python3 - "$id" <<'PY'
import csv, sys
rows = csv.DictReader(l for l in open("mutants/table.csv") if not l.startswith("#"))
print(next((r["file"] for r in rows if r["id"] == sys.argv[1]), ""))
PY
)
[ -n "$file" ] || undecided "not in mutants/table.csv"
[ -f "$file" ] || undecided "$file does not exist"
grep -qx "$file" <(grep -h -v '^-f' $(grep '^-f' "$slice" | awk '{print $2}')) ||
  undecided "$file is not in the slice file list"

modules=$(grep -cE '^module[[:space:]]+[A-Za-z_]' "$file")
[ "$modules" = 1 ] || undecided "$file holds $modules modules, the miter needs exactly one"
module=$(sed -nE 's/^module[[:space:]]+([A-Za-z_][A-Za-z0-9_]*).*/\1/p' "$file")

# -----------------------------------------------------------------------------
# Mutated copy
# -----------------------------------------------------------------------------
rm -rf "$out"
mkdir -p "$out/copy"
cp -r rtl "$out/copy/"
python3 mutants/apply.py "$id" "$out/copy" || undecided "row does not apply, its line has changed"
cmp -s "$file" "$out/copy/$file" && undecided "row left the file unchanged"

sed -E "s/^module[[:space:]]+$module\b/module ${module}_mutant/" "$out/copy/$file" \
  >"$out/${module}_mutant.sv"
grep -qE "^module ${module}_mutant\b" "$out/${module}_mutant.sv" ||
  undecided "module rename did not apply"

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
# The original module is elaborated alone with its default parameters, and
# its ports are read back from yosys with their flattened widths.
yosys -p "read_slang -DSYNTHESIS -DBLR_NO_SVA -Irtl/include -f $slice --top $module; \
  write_json $out/ports.json" >"$out/ports.log" 2>&1 ||
  undecided "yosys could not elaborate $module, see $out/ports.log"

# -----------------------------------------------------------------------------
# Miter
# -----------------------------------------------------------------------------
# Both instances see the same free inputs. Reset (rst_ni) is forced low in
# the first step only, after that it is a free input shared by both. Every
# output pair must be equal from the second step on.
python3 - "$module" "$out/ports.json" "$out/miter.sv" <<'PY' || undecided "miter not written, see above"
import json, sys

module, ports_file, miter_file = sys.argv[1:]
design = json.load(open(ports_file))["modules"]
if module not in design:
    sys.exit(f"{module} not in the yosys netlist")
ports = design[module]["ports"]
if not ports:
    sys.exit(f"{module} has no ports")
if any(p["direction"] not in ("input", "output") for p in ports.values()):
    sys.exit(f"{module} has an inout port")
outputs = [n for n, p in ports.items() if p["direction"] == "output"]
if not outputs:
    sys.exit(f"{module} has no outputs")

def width(name):
    return len(ports[name]["bits"])

lines = ["module blr_miter ("]
inputs = [n for n, p in ports.items() if p["direction"] == "input"]
free = [n for n in inputs if n not in ("clk_i", "rst_ni")]
declared = ["    input logic clk_i", "    input logic rst_ni"]
declared += [f"    input logic [{width(n) - 1}:0] {n}" for n in free]
lines.append(",\n".join(declared))
lines += [");", "", "  logic started = 1'b0;", "  logic rst_n;", "",
          "  always_ff @(posedge clk_i) started <= 1'b1;",
          "  assign rst_n = rst_ni && started;", ""]
for side in ("gold", "mutant"):
    for n in outputs:
        lines.append(f"  logic [{width(n) - 1}:0] {side}_{n};")
lines.append("")

# Inputs go through a streaming concatenation, which converts the flat
# vector to any port type, an enum included.
def connect(name, side):
    if name == "rst_ni":
        return "rst_n"
    if name == "clk_i":
        return name
    if name in inputs:
        return f"{{>>{{{name}}}}}"
    return f"{side}_{name}"

for side, cell in (("gold", module), ("mutant", f"{module}_mutant")):
    lines.append(f"  {cell} u_{side} (")
    lines.append(",\n".join(f"      .{n}({connect(n, side)})" for n in ports))
    lines.append("  );")
    lines.append("")

gold = ", ".join(f"gold_{n}" for n in outputs)
mutant = ", ".join(f"mutant_{n}" for n in outputs)
lines += ["  always_comb begin", "    if (started) begin",
          f"      assert ({{{gold}}} == {{{mutant}}});",
          "    end", "  end", "", "endmodule", ""]
open(miter_file, "w").write("\n".join(lines))
PY

# Registers and memories without a reset start at zero in both copies, so the
# two instances begin in the same state. Independent free start values would
# report differences that come only from uninitialized data.
# A constant select out of range is a warning here, as in Verilator, so that a
# write through it is dropped as the language rules say instead of failing
# the elaboration.
yosys -p "read_slang -DSYNTHESIS -DBLR_NO_SVA -Wno-error=index-oob -Irtl/include -f $slice \
  $out/${module}_mutant.sv $out/miter.sv --top blr_miter; \
  prep -top blr_miter; flatten; memory_map; opt_clean; setundef -zero -init -params; \
  write_rtlil $out/miter.il" >"$out/miter.log" 2>&1 ||
  undecided "yosys could not build the miter, see $out/miter.log"

# -----------------------------------------------------------------------------
# Proof
# -----------------------------------------------------------------------------
cat >"$out/proof.sby" <<SBY
[options]
mode prove

[engines]
abc pdr
abc scorr; pdr

[script]
read_rtlil miter.il
prep -top blr_miter
async2sync
select -assert-count 1 t:\$check t:\$assert

[files]
miter.il
SBY

start=$(date +%s)
(cd "$out" && timeout "${PROOF_TIMEOUT:-1800}" sby -f proof.sby >sby.log 2>&1)
rc=$?
seconds=$(($(date +%s) - start))
status=$(awk '{print $1}' "$out/proof/status" 2>/dev/null)

if [ $rc = 0 ] && [ "$status" = PASS ] && grep -q 'DONE (PASS' "$out/sby.log"; then
  echo "PROVED $id ($module, abc pdr, unbounded, ${seconds} s)"
  exit 0
fi
if [ "$status" = FAIL ]; then
  trace=$(find "$out/proof" -name '*.vcd' | head -1)
  echo "FAILED $id ($module, counterexample ${trace:-not written}, ${seconds} s)"
  exit 1
fi
[ $rc = 124 ] && undecided "wall-clock time-out after ${seconds} s"
undecided "sby status ${status:-missing}, rc $rc, see $out/sby.log"
