// =============================================================================
// blr_tag_pipe_array.sv : tag pipeline array ports and P2 stage
// =============================================================================

`include "blr_assert.svh"

module blr_tag_pipe_array
  import blr_pkg::*;
  import blr_tag_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic p2_clk_i,

    // Pick and payload
    input pick_t    pick_i,
    input payload_t pick_payload_i,

    // Busy-way CAM
    output set_t            bw_set_o,
    input  logic [WAYS-1:0] bw_mask_i,

    // Memory port match
    output logic       mem_match_valid_o,
    output line_addr_t mem_match_addr_o,
    input  wbb_match_t mem_match_i,

    // Configuration
    input logic [PART_W-1:0] stash_part_i,

    // Pass in P2
    output logic      p2_valid_o,
    output pass_t     p2_pass_o,
    output pass_ctx_t p2_ctx_o,

    // Row write of the pass in P5
    input set_t                  write_set_i,
    input logic                  write_tag_i,
    input tag_entry_t [WAYS-1:0] write_tag_row_i,
    input logic                  write_sf_i,
    input sf_entry_t  [WAYS-1:0] write_sf_row_i,

    // Bank ports
    output logic     [BANKS-1:0] tag_req_o,
    output logic     [BANKS-1:0] tag_we_o,
    output row_t     [BANKS-1:0] tag_addr_o,
    output tag_row_t             tag_wdata_o,
    output logic     [BANKS-1:0] sf_req_o,
    output logic     [BANKS-1:0] sf_we_o,
    output row_t     [BANKS-1:0] sf_addr_o,
    output sf_row_t              sf_wdata_o
);

  // ===========================================================================
  // P2 registers
  // ===========================================================================
  logic  p2_valid_q;
  pass_t p2_q;

  // ===========================================================================
  // P1: array read and same-set check
  // ===========================================================================
  set_t  pick_set;
  bank_t pick_bank;
  logic  same_set;
  pass_t p1;

  assign pick_set  = set_of(pick_i.addr);
  assign pick_bank = bank_of(pick_set);

  // A pass one cycle behind a live pass on its set is killed. It travels on
  // and returns a replay result. Passes further behind take the rows of the
  // pass ahead in P3.
  assign same_set  = p2_valid_q && !p2_q.kill && (p2_q.set == pick_set);

  always_comb begin
    p1.kill   = same_set;
    p1.kind   = pick_i.kind;
    p1.id     = pick_i.id;
    p1.addr   = pick_i.addr;
    p1.opcode = pick_i.opcode;
    p1.set    = pick_set;
  end

  assign bw_set_o          = pick_set;
  assign mem_match_valid_o = pick_i.valid;
  assign mem_match_addr_o  = pick_i.addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= pick_i.valid;
    end
  end

  always_ff @(posedge p2_clk_i) begin
    p2_q <= p1;
  end

  assign p2_valid_o = p2_valid_q;
  assign p2_pass_o  = p2_q;

  // ===========================================================================
  // P2: payload, busy ways and memory match
  // ===========================================================================
  always_comb begin
    p2_ctx_o.payload = pick_payload_i;
    p2_ctx_o.part = (p2_q.kind == PASS_REQ && p2_q.opcode == REQ_STASH_WRITE) ?
        stash_part_i : pick_payload_i.part_id;
    p2_ctx_o.busy = bw_mask_i;
    p2_ctx_o.mem = mem_match_i;
  end

  // ===========================================================================
  // P5: row encode
  // ===========================================================================
  bank_t write_bank;
  row_t  write_row;

  assign write_bank = bank_of(write_set_i);
  assign write_row  = row_of(write_set_i);

  for (genvar w = 0; w < WAYS; w++) begin : g_encode
    blr_tag_ecc_enc u_tag_enc (
        .entry_i   (write_tag_row_i[w]),
        .codeword_o(tag_wdata_o[w*TAG_CW+:TAG_CW])
    );

    blr_sf_ecc_enc u_sf_enc (
        .entry_i   (write_sf_row_i[w]),
        .codeword_o(sf_wdata_o[w*SF_CW+:SF_CW])
    );
  end

  // ===========================================================================
  // Bank port choice
  // ===========================================================================
  // A bank takes the P5 write or the P1 read. The pick never reads the bank
  // written in P5 because it skipped block_bank one cycle earlier.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign tag_we_o[b]   = write_tag_i && (write_bank == bank_t'(b));
    assign sf_we_o[b]    = write_sf_i && (write_bank == bank_t'(b));
    assign tag_req_o[b]  = tag_we_o[b] || (pick_i.valid && (pick_bank == bank_t'(b)));
    assign sf_req_o[b]   = sf_we_o[b] || (pick_i.valid && (pick_bank == bank_t'(b)));
    assign tag_addr_o[b] = tag_we_o[b] ? write_row : row_of(pick_set);
    assign sf_addr_o[b]  = sf_we_o[b] ? write_row : row_of(pick_set);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  /* verilator lint_off SYNCASYNCNET */
  `BLR_COVER(c_same_set_kill, pick_i.valid && same_set)

  // Array port use
  `BLR_ASSERT(a_no_bank_clash, !(write_tag_i && pick_i.valid && (pick_bank == write_bank)))
  `BLR_ASSERT(a_one_tag_write, $onehot0(tag_we_o))
  `BLR_ASSERT(a_one_sf_write, $onehot0(sf_we_o))
  /* verilator lint_on SYNCASYNCNET */

endmodule
