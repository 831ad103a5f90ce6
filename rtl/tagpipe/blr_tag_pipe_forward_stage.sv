// =============================================================================
// blr_tag_pipe_forward_stage.sv : tag pipeline P3 registers and forwards
// =============================================================================

`include "blr_assert.svh"

module blr_tag_pipe_forward_stage
  import blr_pkg::*;
  import blr_tag_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic p3_clk_i,

    // Pass in P2
    input logic      p2_valid_i,
    input pass_t     p2_pass_i,
    input pass_ctx_t p2_ctx_i,

    // Bank rows
    input tag_row_t [BANKS-1:0] tag_rdata_i,
    input sf_row_t  [BANKS-1:0] sf_rdata_i,

    // Completed passes ahead on the set
    /* verilator lint_off UNUSEDSIGNAL */
    // The forward reads the rows, reservations and removals of the effect
    input effect_t effect_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input set_t    p5_set_i,
    input logic    hold_match_i,
    input fwd_t    hold_i,

    // Pass in P3
    output logic      p3_valid_o,
    output pass_t     p3_pass_o,
    output pass_ctx_t p3_ctx_o,

    // Rows of the pass's bank
    output tag_row_t p3_tag_row_o,
    output sf_row_t  p3_sf_row_o,

    // Forward sources
    output logic fwd_near_o,
    output logic fwd_tag_o,
    output logic fwd_sf_o,

    // Forwarded rows and removal
    output tag_entry_t [WAYS-1:0] fwd_tag_row_o,
    output sf_entry_t  [WAYS-1:0] fwd_sf_row_o,
    output logic                  fwd_removed_o
);

  // ===========================================================================
  // Stage registers
  // ===========================================================================
  logic p3_valid_q;
  pass_t p3_q;
  pass_ctx_t p3_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_i;
    end
  end

  always_ff @(posedge p3_clk_i) begin
    p3_q     <= p2_pass_i;
    p3_ctx_q <= p2_ctx_i;
  end

  // ===========================================================================
  // P3: forward from the pass ahead on the same set
  // ===========================================================================
  // The completed pass two cycles ahead is in P5, and the one three cycles
  // ahead is in the hold. Both match at once only if those two passes were
  // one cycle apart on the set, which the P1 kill prevents.
  logic fwd_near, fwd_far, fwd_any;
  fwd_t fwd_near_data, fwd;

  assign fwd_near      = p3_valid_q && effect_i.complete && (p5_set_i == p3_q.set);
  assign fwd_far       = p3_valid_q && hold_match_i;
  assign fwd_any       = fwd_near || fwd_far;
  assign fwd_near_data = forward_of(effect_i, p3_q.kind, p3_q.addr);
  assign fwd           = fwd_near ? fwd_near_data : hold_i;

  assign fwd_near_o    = fwd_near;
  assign fwd_tag_o     = fwd_any && fwd.tag_we;
  assign fwd_sf_o      = fwd_any && fwd.sf_we;
  assign fwd_tag_row_o = fwd.tag_row;
  assign fwd_sf_row_o  = fwd.sf_row;
  assign fwd_removed_o = fwd_any && fwd.removed;

  // ===========================================================================
  // P3: bank row select
  // ===========================================================================
  assign p3_tag_row_o = tag_rdata_i[bank_of(p3_q.set)];
  assign p3_sf_row_o  = sf_rdata_i[bank_of(p3_q.set)];

  // ===========================================================================
  // P3: outputs
  // ===========================================================================
  // The busy-way mask was captured before the reservations of the pass
  // ahead reached the busy-way CAM.
  always_comb begin
    p3_ctx_o      = p3_ctx_q;
    p3_ctx_o.busy = p3_ctx_q.busy | (fwd_any ? fwd.rsv : '0);
  end

  assign p3_valid_o = p3_valid_q;
  assign p3_pass_o  = p3_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  /* verilator lint_off SYNCASYNCNET */
  // The pass in P3 has at most one source to forward from.
  `BLR_ASSERT(a_one_forward_source, !(fwd_near && fwd_far))

  `BLR_COVER(c_forward_near, fwd_near && !p3_q.kill)
  `BLR_COVER(c_forward_far, fwd_far && !p3_q.kill)
  `BLR_COVER(c_forward_tag_row, fwd_any && fwd.tag_we && !p3_q.kill)
  `BLR_COVER(c_forward_sf_row, fwd_any && fwd.sf_we && !p3_q.kill)
  `BLR_COVER(c_forward_busy_way, fwd_any && (fwd.rsv != '0) && !p3_q.kill)
  `BLR_COVER(c_forward_removed_near, fwd_near && fwd.removed && !p3_q.kill)
  `BLR_COVER(c_forward_removed_far, fwd_far && fwd.removed && !p3_q.kill)
  /* verilator lint_on SYNCASYNCNET */

endmodule
