// =============================================================================
// blr_tracker_chain_formal.sv : proof harness for blr_tracker_chain
// =============================================================================

module blr_tracker_chain_formal
  import blr_pkg::*;
  import blr_tracker_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 join_valid_i,
    input logic [    TRK_W-1:0] join_id_i,
    input line_t                join_line_i,
    input logic                 bi_valid_i,
    input logic [HOME_ID_W-1:0] bi_id_i,
    input line_t                bi_line_i,
    input logic [    NODES-1:0] passed_i,
    input logic [    NODES-1:0] done_i
);

  // reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  logic [NODES-1:0] live;
  logic [NODES-1:0] active;

  // The tracker table appends to a free tracker, places a BI in a free node,
  // and completes only active nodes. Two line addresses stand for every line.
  always_comb begin
    if (rst_ni) begin
      assume (!join_valid_i || (32'(join_id_i) < TRACKERS && !live[join_id_i]));
      assume (!bi_valid_i || (32'(bi_id_i) < NODES && !live[bi_id_i]));
      assume (!(join_valid_i && bi_valid_i) || HOME_ID_W'(join_id_i) != bi_id_i);
      assume ((done_i & ~(live & active)) == '0);
      assume ((join_line_i >> 1) == '0);
      assume ((bi_line_i >> 1) == '0);
    end
  end

  blr_tracker_chain u_chain (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .join_valid_i(join_valid_i),
      .join_id_i   (join_id_i),
      .join_line_i (join_line_i),
      .bi_valid_i  (bi_valid_i),
      .bi_id_i     (bi_id_i),
      .bi_line_i   (bi_line_i),
      .passed_i    (passed_i),
      .done_i      (done_i),
      .live_o      (live),
      .active_o    (active),
      .retire_o    (),
      .bi_match_o  (),
      .line_o      ()
  );

endmodule
