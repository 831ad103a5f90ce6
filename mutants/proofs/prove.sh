#!/usr/bin/env bash
# =============================================================================
# prove.sh : tracker entry mutant equivalence proof
# =============================================================================
# usage: prove.sh ID   (prints PROVED, FAILED or UNDECIDED; exits 0 only on PROVED)
# The row is a deliberate test bug, applied only to a copy under build/proofs.
set -u
cd "$(dirname "$0")/../.." || exit 1
export TMPDIR=/tmp

id=${1:-}
entry=rtl/tracker/blr_tracker_entry.sv
out=build/proofs/$id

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
[ "$file" = "$entry" ] || undecided "row is in $file, the miter covers $entry only"

# -----------------------------------------------------------------------------
# Mutated copy
# -----------------------------------------------------------------------------
rm -rf "$out"
mkdir -p "$out/copy"
cp -r rtl "$out/copy/"
python3 mutants/apply.py "$id" "$out/copy" || undecided "row does not apply, its line has changed"
cmp -s "$entry" "$out/copy/$entry" && undecided "row left the file unchanged"

sed 's/^module blr_tracker_entry$/module blr_tracker_entry_mutant/' "$out/copy/$entry" \
  >"$out/blr_tracker_entry_mutant.sv"
grep -q '^module blr_tracker_entry_mutant$' "$out/blr_tracker_entry_mutant.sv" ||
  undecided "module rename did not apply"

# -----------------------------------------------------------------------------
# Miter
# -----------------------------------------------------------------------------
# Both instances see the same free inputs. Reset is forced low in the first
# step only; after that rst_ni is a free input shared by both.
cat >"$out/miter.sv" <<'SV'
module miter
  import blr_pkg::*;
  import blr_tracker_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         take_i,
    input logic                         join_i,
    input req_op_e                      join_op_i,
    input logic                         lend_i,
    input bi_create_t                   bi_create_i,
    input logic                         active_i,
    input logic                         retire_i,
    input node_hit_t                    hit_i,
    input event_info_t                  info_i,
    input pass_result_t                 pass_i,
    input logic         [RES_KINDS-1:0] wake_i,
    input logic                         pick_i,
    input logic                         rsp_grant_i,
    input logic                         dat_grant_i,
    input logic                         snp_grant_i,
    input logic                         wr_grant_i,
    input logic                         wbb_grant_i
);

  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) started <= 1'b1;
  assign rst_n = rst_ni && started;

  typedef struct packed {
    logic               free;
    logic               ready;
    logic               evict_class;
    logic               second;
    req_op_e            op;
    logic               passed;
    logic               done;
    logic               wait_bi;
    logic               expect_ack;
    logic               expect_data;
    logic               cancel;
    logic               rsp_req;
    rsp_op_e            rsp_op;
    logic               dat_req;
    logic               dat_stash;
    line_state_e        dat_grant;
    logic               dat_err;
    logic               snp_req;
    logic               snp_bi;
    logic               wr_req;
    logic               wbb_req;
    logic               wbb_release;
    logic               way_rsv;
    way_t               way;
    logic [WBB_W-1:0]   wbb_idx;
  } entry_out_t;

  entry_out_t gold, mutant;

`define MITER_ENTRY(module_name, result) \
  module_name u_``result ( \
      .clk_i, .rst_ni(rst_n), .take_i, .join_i, .join_op_i, .lend_i, .bi_create_i, \
      .active_i, .retire_i, .hit_i, .info_i, .pass_i, .wake_i, .pick_i, .rsp_grant_i, \
      .dat_grant_i, .snp_grant_i, .wr_grant_i, .wbb_grant_i, \
      .free_o(result.free), .ready_o(result.ready), .evict_class_o(result.evict_class), \
      .second_o(result.second), .op_o(result.op), .passed_o(result.passed), \
      .done_o(result.done), .wait_bi_o(result.wait_bi), .expect_ack_o(result.expect_ack), \
      .expect_data_o(result.expect_data), .cancel_o(result.cancel), \
      .rsp_req_o(result.rsp_req), .rsp_op_o(result.rsp_op), .dat_req_o(result.dat_req), \
      .dat_stash_o(result.dat_stash), .dat_grant_o(result.dat_grant), \
      .dat_err_o(result.dat_err), .snp_req_o(result.snp_req), .snp_bi_o(result.snp_bi), \
      .wr_req_o(result.wr_req), .wbb_req_o(result.wbb_req), \
      .wbb_release_o(result.wbb_release), .way_rsv_o(result.way_rsv), \
      .way_o(result.way), .wbb_idx_o(result.wbb_idx));

  `MITER_ENTRY(blr_tracker_entry, gold)
  `MITER_ENTRY(blr_tracker_entry_mutant, mutant)

  // Every output of the two instances
  always_comb begin
    if (started) begin
      assert (gold == mutant);
    end
  end

endmodule
SV

# -----------------------------------------------------------------------------
# Proof
# -----------------------------------------------------------------------------
cat >"$out/proof.sby" <<SBY
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DBLR_NO_SVA -Irtl/include rtl/pkg/blr_pkg.sv rtl/tracker/blr_tracker_pkg.sv rtl/tracker/blr_tracker_entry.sv blr_tracker_entry_mutant.sv miter.sv --top miter
prep -top miter
async2sync
select -assert-count 1 t:\$check t:\$assert

[files]
rtl/include/blr_assert.svh ../../../rtl/include/blr_assert.svh
rtl/pkg/blr_pkg.sv ../../../rtl/pkg/blr_pkg.sv
rtl/tracker/blr_tracker_pkg.sv ../../../rtl/tracker/blr_tracker_pkg.sv
rtl/tracker/blr_tracker_entry.sv ../../../$entry
blr_tracker_entry_mutant.sv
miter.sv
SBY

start=$(date +%s)
(cd "$out" && timeout "${PROOF_TIMEOUT:-1800}" sby -f proof.sby >sby.log 2>&1)
rc=$?
seconds=$(($(date +%s) - start))
status=$(cat "$out/proof/status" 2>/dev/null | awk '{print $1}')

if [ $rc = 0 ] && [ "$status" = PASS ] && grep -q 'DONE (PASS' "$out/sby.log"; then
  echo "PROVED $id (abc pdr, unbounded, ${seconds} s)"
  exit 0
fi
if [ "$status" = FAIL ]; then
  trace=$(find "$out/proof" -name '*.vcd' | head -1)
  echo "FAILED $id (counterexample ${trace:-not written}, ${seconds} s)"
  exit 1
fi
[ $rc = 124 ] && undecided "wall-clock time-out after ${seconds} s"
undecided "sby status ${status:-missing}, rc $rc, see $out/sby.log"
