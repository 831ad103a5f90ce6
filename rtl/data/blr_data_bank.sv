// =============================================================================
// blr_data_bank.sv : one data bank with queue, macros and sleep
// =============================================================================

`include "blr_assert.svh"

module blr_data_bank
  import blr_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH  = 8,
    parameter int unsigned RETURN_DEPTH = 3
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Commands
    input  logic        [PASS_BANK_CMDS-1:0] pass_valid_i,
    input  bank_cmd_t   [PASS_BANK_CMDS-1:0] pass_cmd_i,
    input  bank_drain_t                      pass_drain_i,
    input  logic                             write_push_i,
    input  bank_cmd_t                        write_cmd_i,
    output logic                             free_o,
    output logic                             drain_free_o,
    output logic                             write_ready_o,
    // Write path
    output logic                             write_request_o,
    output bank_cmd_t                        head_o,
    input  logic                             write_start_i,
    input  logic                             write_stage1_i,
    input  row_t                             write_stage1_row_i,
    input  way_t                             write_stage1_way_i,
    input  logic                             write_land_i,
    input  bank_cmd_t                        write_land_cmd_i,
    input  logic        [       LINE_CW-1:0] write_data_i,
    // Read return
    output logic                             return_valid_o,
    output bank_cmd_t                        return_cmd_o,
    output logic                             return_blocked_o,
    output logic        [       LINE_CW-1:0] return_code_o,
    input  logic                             return_pop_i,
    // Power
    input  logic        [  SLEEP_IDLE_W-1:0] sleep_idle_i,
    input  logic                             wake_i,
    input  logic        [    WAY_GROUPS-1:0] group_gate_i,
    output logic                             clk_en_o,
    output logic                             asleep_o
);

  localparam int unsigned Pushes = PASS_BANK_CMDS + 1;
  localparam int unsigned CountW = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned ReturnCountW = $clog2(RETURN_DEPTH + 1);
  localparam int unsigned GroupW = $clog2(WAY_GROUPS);
  localparam int unsigned MacroDepth = ROWS * (WAYS / WAY_GROUPS);
  localparam int unsigned WakeHold = 8;
  localparam int unsigned HoldW = $clog2(WakeHold + 1);

  localparam int unsigned GroupLsb = WAY_W - GroupW;

  typedef logic [GroupW-1:0] group_t;

  // ===========================================================================
  // Queue
  // ===========================================================================
  // A tracker write enters only when a P4 reservation made in the same
  // cycle still fits after it.
  logic                   queue_head_valid;
  bank_cmd_t              queue_head;
  logic                   queue_pop;
  logic      [CountW-1:0] queue_count;
  logic      [CountW+1:0] queue_committed;
  logic      [Pushes-1:0] push;
  bank_cmd_t [Pushes-1:0] push_cmd;

  always_comb begin
    queue_committed = (CountW + 2)'(queue_count);
    for (int unsigned slot = 0; slot < PASS_BANK_CMDS; slot++) begin
      queue_committed = queue_committed + (CountW + 2)'(pass_valid_i[slot]);
    end
  end

  assign write_ready_o = queue_committed + (CountW + 2)'(1 + PASS_BANK_CMDS) <=
                         (CountW + 2)'(QUEUE_DEPTH);
  assign free_o = queue_committed + (CountW + 2)'(PASS_BANK_CMDS) <= (CountW + 2)'(QUEUE_DEPTH);

  assign push = {write_push_i, pass_valid_i};
  assign push_cmd = {write_cmd_i, pass_cmd_i};

  blr_data_bank_queue #(
      .DEPTH (QUEUE_DEPTH),
      .PUSHES(Pushes)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push),
      .push_cmd_i  (push_cmd),
      .head_valid_o(queue_head_valid),
      .head_o      (queue_head),
      .pop_i       (queue_pop),
      .count_o     (queue_count)
  );

  assign head_o = queue_head;

  // ===========================================================================
  // Drain register
  // ===========================================================================
  // A BANK_READ_DRAIN command keeps its ways and WBB entries here. At the
  // head of the queue it issues one read per way, lowest first, and leaves
  // the queue with the last, so the queue order holds for every read.
  logic                            drain_load;
  logic                            drain_valid_q;
  logic      [WAYS-1:0]            drain_ways_q;
  logic      [WAYS-1:0][WBB_W-1:0] drain_idx_q;
  logic                            head_is_drain;
  logic      [WAYS-1:0]            drain_onehot;
  way_t                            drain_way;
  logic                            drain_any;
  logic                            drain_last;
  bank_cmd_t                       issue_cmd;
  logic                            read_pop;

  always_comb begin
    drain_load = 1'b0;
    for (int unsigned slot = 0; slot < PASS_BANK_CMDS; slot++) begin
      drain_load = drain_load || (pass_valid_i[slot] && pass_cmd_i[slot].op == BANK_READ_DRAIN);
    end
  end

  assign drain_free_o  = !drain_valid_q && !drain_load;
  assign head_is_drain = queue_head.op == BANK_READ_DRAIN;

  blr_prio_enc #(
      .N(WAYS)
  ) u_drain_way (
      .in_i    (drain_ways_q),
      .onehot_o(drain_onehot),
      .index_o (drain_way),
      .valid_o (drain_any)
  );

  assign drain_last = (drain_ways_q & ~drain_onehot) == '0;

  always_comb begin
    issue_cmd = queue_head;
    if (head_is_drain) begin
      issue_cmd.op      = BANK_READ_WBB;
      issue_cmd.way     = drain_way;
      issue_cmd.wbb_idx = drain_idx_q[drain_way];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_valid_q <= 1'b0;
      drain_ways_q  <= '0;
      drain_idx_q   <= '0;
    end else if (drain_load) begin
      drain_valid_q <= 1'b1;
      drain_ways_q  <= pass_drain_i.ways;
      drain_idx_q   <= pass_drain_i.idx;
    end else if (read_pop && head_is_drain) begin
      drain_valid_q <= !drain_last;
      drain_ways_q  <= drain_ways_q & ~drain_onehot;
    end
  end

  // ===========================================================================
  // Light sleep
  // ===========================================================================
  // The macros may be accessed only after sleep has been low for two
  // cycles. An early wake holds the bank awake long enough for the pass
  // that sent it to queue its command.
  logic                    sleep_q;
  logic                    sleep_past_q;
  logic                    awake;
  logic                    waking;
  logic                    busy;
  logic                    wake_request;
  logic [SLEEP_IDLE_W-1:0] idle_count_q;
  logic [       HoldW-1:0] hold_q;
  logic                    access_pending;

  assign awake        = !sleep_q && !sleep_past_q;
  assign waking       = !sleep_q && sleep_past_q;
  assign wake_request = wake_i || queue_head_valid || (push != '0);
  assign busy         = wake_request || access_pending || (hold_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sleep_q      <= 1'b0;
      sleep_past_q <= 1'b0;
      idle_count_q <= '0;
      hold_q       <= '0;
    end else begin
      sleep_past_q <= sleep_q;

      if (wake_i) begin
        hold_q <= HoldW'(WakeHold);
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end

      if (sleep_q) begin
        if (wake_request) begin
          sleep_q <= 1'b0;
        end
        idle_count_q <= '0;
      end else if (busy || sleep_idle_i == '0) begin
        idle_count_q <= '0;
      end else if ({1'b0, idle_count_q} + 1'b1 >= {1'b0, sleep_idle_i}) begin
        sleep_q      <= 1'b1;
        idle_count_q <= '0;
      end else begin
        idle_count_q <= idle_count_q + 1'b1;
      end
    end
  end

  assign asleep_o = sleep_q;

  // ===========================================================================
  // Issue
  // ===========================================================================
  // A landing write owns the access stage, so no read pops in the cycle
  // before. A read also waits behind an older write to its own row and way
  // that has not reached the macro.
  logic                         stage_a_valid_q;
  logic                         stage_a_write_q;
  logic                         stage_a_blocked_q;
  bank_cmd_t                    stage_a_cmd_q;
  logic      [             1:0] read_stage_valid_q;
  logic      [ReturnCountW-1:0] return_count;
  logic      [ReturnCountW+1:0] return_committed;
  logic                         head_is_write;
  logic                         read_hazard;
  logic                         return_room;

  assign head_is_write = queue_head.op == BANK_WRITE;

  assign read_hazard = write_stage1_i && write_stage1_row_i == issue_cmd.row &&
                       write_stage1_way_i == issue_cmd.way;

  assign return_committed = (ReturnCountW + 2)'(return_count) +
                            (ReturnCountW + 2)'(stage_a_valid_q && !stage_a_write_q) +
                            (ReturnCountW + 2)'(read_stage_valid_q[0]) +
                            (ReturnCountW + 2)'(read_stage_valid_q[1]);
  assign return_room = return_committed < (ReturnCountW + 2)'(RETURN_DEPTH);

  assign read_pop = queue_head_valid && !head_is_write && awake && !write_land_i &&
                    !read_hazard && return_room;

  assign write_request_o = queue_head_valid && head_is_write && awake;
  assign queue_pop = (read_pop && (!head_is_drain || drain_last)) || write_start_i;

  assign access_pending = stage_a_valid_q || (read_stage_valid_q != '0) || write_stage1_i ||
                          write_land_i || write_start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_a_valid_q <= 1'b0;
      stage_a_write_q <= 1'b0;
    end else begin
      stage_a_valid_q <= read_pop || write_land_i;
      stage_a_write_q <= write_land_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_land_i) begin
      stage_a_cmd_q     <= write_land_cmd_i;
      stage_a_blocked_q <= group_gate_i[write_land_cmd_i.way[WAY_W-1:GroupLsb]];
    end else if (read_pop) begin
      stage_a_cmd_q     <= issue_cmd;
      stage_a_blocked_q <= group_gate_i[issue_cmd.way[WAY_W-1:GroupLsb]];
    end
  end

  // ===========================================================================
  // Clock gate
  // ===========================================================================
  // The clock runs in reset and for two cycles after it, so the macro
  // wrappers have seen sleep low before their first access.
  logic [1:0] warm_q;
  logic       gated_clk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warm_q <= '1;
    end else begin
      warm_q <= {warm_q[0], 1'b0};
    end
  end

  assign clk_en_o = queue_head_valid || stage_a_valid_q || (read_stage_valid_q != '0) || waking ||
                    warm_q[1];

  blr_clock_gate u_clock_gate (
      .clk_i    (clk_i),
      .enable_i (clk_en_o),
      .test_en_i(1'b0),
      .clk_o    (gated_clk)
  );

  // ===========================================================================
  // Way-group macros
  // ===========================================================================
  // A command to a gated group never enables its macro. The read returns
  // with every granule poisoned.
  logic [WAY_GROUPS-1:0][LINE_CW-1:0] macro_rdata;
  logic [WAY_GROUPS-1:0]              macro_rvalid;

  for (genvar group = 0; group < WAY_GROUPS; group++) begin : g_group
    logic macro_req;

    assign macro_req = stage_a_valid_q && !stage_a_blocked_q &&
                       stage_a_cmd_q.way[WAY_W-1:GroupLsb] == group_t'(group);

    blr_ram_sp #(
        .DEPTH(MacroDepth),
        .WIDTH(LINE_CW)
    ) u_macro (
        .clk_i   (gated_clk),
        .rst_ni  (rst_ni),
        .req_i   (macro_req),
        .we_i    (stage_a_write_q),
        .addr_i  ({stage_a_cmd_q.row, stage_a_cmd_q.way[GroupLsb-1:0]}),
        .wdata_i (write_data_i),
        .rvalid_o(macro_rvalid[group]),
        .rdata_o (macro_rdata[group]),
        .sleep_i (sleep_q),
        .pgate_i (group_gate_i[group])
    );
  end

  // ===========================================================================
  // Read stages
  // ===========================================================================
  bank_cmd_t [1:0] read_stage_cmd_q;
  logic      [1:0] read_stage_blocked_q;
  logic            stage_a_read;

  assign stage_a_read = stage_a_valid_q && !stage_a_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_stage_valid_q <= '0;
    end else begin
      read_stage_valid_q <= {read_stage_valid_q[0], stage_a_read};
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_a_read) begin
      read_stage_cmd_q[0]     <= stage_a_cmd_q;
      read_stage_blocked_q[0] <= stage_a_blocked_q;
    end
    if (read_stage_valid_q[0]) begin
      read_stage_cmd_q[1]     <= read_stage_cmd_q[0];
      read_stage_blocked_q[1] <= read_stage_blocked_q[0];
    end
  end

  // ===========================================================================
  // Return buffer
  // ===========================================================================
  typedef struct packed {
    bank_cmd_t          cmd;
    logic               blocked;
    logic [LINE_CW-1:0] code;
  } return_entry_t;

  return_entry_t return_in;
  return_entry_t return_out;
  logic          return_in_ready;

  assign return_in = '{
          cmd: read_stage_cmd_q[1],
          blocked: read_stage_blocked_q[1],
          code:
          read_stage_blocked_q[1]
          ?
          '0
          :
          macro_rdata[read_stage_cmd_q[1].way[WAY_W-1:GroupLsb]]
      };

  blr_fifo #(
      .WIDTH($bits(return_entry_t)),
      .DEPTH(RETURN_DEPTH)
  ) u_return (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (read_stage_valid_q[1]),
      .in_ready_o (return_in_ready),
      .in_data_i  (return_in),
      .out_valid_o(return_valid_o),
      .out_ready_i(return_pop_i),
      .out_data_o (return_out),
      .count_o    (return_count)
  );

  assign return_cmd_o     = return_out.cmd;
  assign return_blocked_o = return_out.blocked;
  assign return_code_o    = return_out.code;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [WAYS-1:0] gated_ways;

  for (genvar w = 0; w < WAYS; w++) begin : g_gated_way
    assign gated_ways[w] = group_gate_i[w/(WAYS/WAY_GROUPS)];
  end

  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(PassKnown, pass_valid_i)
  `BLR_ASSERT_KNOWN(WriteKnown, {write_push_i, write_start_i, write_stage1_i, write_land_i})
  `BLR_ASSERT_KNOWN(WakeKnown, wake_i)
  for (genvar slot = 0; slot < PASS_BANK_CMDS; slot++) begin : g_pass_check
    `BLR_ASSERT(PassCmdIsRead, pass_valid_i[slot] |-> pass_cmd_i[slot].op != BANK_WRITE)
  end
  `BLR_ASSERT(TrackerCmdIsWrite, write_push_i |-> write_cmd_i.op == BANK_WRITE)
  `BLR_ASSERT(DrainLoadedOnce, drain_load |-> !drain_valid_q)
  `BLR_ASSERT(DrainLoadHasWays, drain_load |-> pass_drain_i.ways != '0)
  `BLR_ASSERT(DrainHeadLoaded, queue_head_valid && head_is_drain |-> drain_valid_q && drain_any)
  `BLR_ASSERT(DrainWaysUngated, drain_load |-> (pass_drain_i.ways & gated_ways) == '0)
  `BLR_ASSERT(DrainIdleEmpty, !drain_valid_q |-> drain_ways_q == '0)
  `BLR_COVER(DrainExpanded, read_pop && head_is_drain && !drain_last)
  `BLR_COVER(DrainBehindWrite, read_hazard && queue_head_valid && head_is_drain)
  `BLR_ASSERT(WriteStartsAtHead, write_start_i |-> write_request_o)
  `BLR_ASSERT(OneAccessSource, !(read_pop && write_land_i))
  `BLR_ASSERT(
      MacroReturns,
      read_stage_valid_q[1] && !read_stage_blocked_q[1] |-> macro_rvalid[read_stage_cmd_q[1].way[WAY_W-1:GroupLsb]])
  `BLR_ASSERT(ReturnNeverFull, read_stage_valid_q[1] |-> return_in_ready)
  `BLR_ASSERT(NoAccessAsleep, stage_a_valid_q |-> !sleep_q && !$past(sleep_q) && !$past(sleep_q, 2))
  `BLR_ASSERT(ClockOnForAccess, stage_a_valid_q || read_stage_valid_q != '0 |-> clk_en_o)
  `BLR_ASSERT(NoGatedGroupAccess, stage_a_valid_q |-> !stage_a_blocked_q)
  `BLR_ASSERT(SleepOnlyIdle, $rose(sleep_q) |-> $past(!access_pending && !queue_head_valid))
  `BLR_COVER(WakeWithCommand, waking && queue_head_valid)
  `BLR_COVER(ReadBehindWrite, read_hazard && queue_head_valid && !head_is_write)
  `BLR_COVER(ReturnFull, !return_room && queue_head_valid && !head_is_write)
  /* verilator lint_on SYNCASYNCNET */

endmodule
