// =============================================================================
// blr_data_array.sv : four data banks with ECC and buffer ports
// =============================================================================

`include "blr_assert.svh"

module blr_data_array
  import blr_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH  = 8,
    parameter int unsigned RETURN_DEPTH = 3
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Reads queued by P5
    input  logic         [PASS_BANK_CMDS-1:0] pass_cmd_valid_i,
    input  bank_t                             pass_cmd_bank_i,
    input  bank_cmd_t    [PASS_BANK_CMDS-1:0] pass_cmd_i,
    input  bank_drain_t                       pass_drain_i,
    output logic         [         BANKS-1:0] bankq_free_o,
    output logic         [         BANKS-1:0] bank_drain_free_o,
    // Writes from the tracker table
    input  logic         [         BANKS-1:0] wr_cmd_valid_i,
    input  bank_cmd_t    [         BANKS-1:0] wr_cmd_i,
    output logic         [         BANKS-1:0] wr_cmd_ready_o,
    // Data buffer read for writes
    output logic                              dbuf_rd_valid_o,
    output logic         [     HOME_ID_W-1:0] dbuf_rd_id_o,
    input  logic                              dbuf_rd_ready_i,
    input  logic                              dbuf_rd_data_valid_i,
    input  logic         [      GRANULES-1:0] dbuf_rd_poison_i,
    input  logic         [        LINE_W-1:0] dbuf_rd_data_i,
    // Read data to the data buffer
    output logic                              dbuf_wr_valid_o,
    output dbuf_wr_t                          dbuf_wr_o,
    input  logic                              dbuf_wr_ready_i,
    // Read data to a WBB entry
    output logic                              wbb_fill_valid_o,
    output wbb_fill_t                         wbb_fill_o,
    input  logic                              wbb_fill_ready_i,
    // Completion and errors
    output id_pulse_t    [         BANKS-1:0] rd_done_o,
    output id_pulse_t    [         BANKS-1:0] wr_done_o,
    output err_report_t                       err_o,
    output scrub_check_t                      check_o,
    // Power
    input  logic         [  SLEEP_IDLE_W-1:0] sleep_idle_i,
    input  logic         [         BANKS-1:0] bank_wake_i,
    input  logic         [    WAY_GROUPS-1:0] group_gate_i,
    output logic         [         BANKS-1:0] bank_clk_en_o,
    output logic         [         BANKS-1:0] bank_asleep_o
);

  // ===========================================================================
  // Banks
  // ===========================================================================
  logic      [  BANKS-1:0]              bank_free;
  logic      [  BANKS-1:0]              bank_write_ready;
  logic      [  BANKS-1:0]              bank_write_request;
  bank_cmd_t [  BANKS-1:0]              bank_head;
  logic      [  BANKS-1:0]              bank_write_start;
  logic      [  BANKS-1:0]              bank_return_valid;
  bank_cmd_t [  BANKS-1:0]              bank_return_cmd;
  logic      [  BANKS-1:0]              bank_return_blocked;
  logic      [  BANKS-1:0][LINE_CW-1:0] bank_return_code;
  logic      [  BANKS-1:0]              bank_return_pop;

  logic                                 write_stage1_valid_q;
  bank_t                                write_stage1_bank_q;
  bank_cmd_t                            write_stage1_cmd_q;
  logic                                 write_stage2_valid_q;
  bank_t                                write_stage2_bank_q;
  bank_cmd_t                            write_stage2_cmd_q;
  logic      [LINE_CW-1:0]              write_data_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [PASS_BANK_CMDS-1:0] pass_here;

    assign pass_here = pass_cmd_valid_i & {PASS_BANK_CMDS{pass_cmd_bank_i == bank_t'(bank)}};

    blr_data_bank #(
        .QUEUE_DEPTH (QUEUE_DEPTH),
        .RETURN_DEPTH(RETURN_DEPTH)
    ) u_bank (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .pass_valid_i      (pass_here),
        .pass_cmd_i        (pass_cmd_i),
        .pass_drain_i      (pass_drain_i),
        .write_push_i      (wr_cmd_valid_i[bank] && bank_write_ready[bank]),
        .write_cmd_i       (wr_cmd_i[bank]),
        .free_o            (bank_free[bank]),
        .drain_free_o      (bank_drain_free_o[bank]),
        .write_ready_o     (bank_write_ready[bank]),
        .write_request_o   (bank_write_request[bank]),
        .head_o            (bank_head[bank]),
        .write_start_i     (bank_write_start[bank]),
        .write_stage1_i    (write_stage1_valid_q && write_stage1_bank_q == bank_t'(bank)),
        .write_stage1_row_i(write_stage1_cmd_q.row),
        .write_stage1_way_i(write_stage1_cmd_q.way),
        .write_land_i      (write_stage2_valid_q && write_stage2_bank_q == bank_t'(bank)),
        .write_land_cmd_i  (write_stage2_cmd_q),
        .write_data_i      (write_data_q),
        .return_valid_o    (bank_return_valid[bank]),
        .return_cmd_o      (bank_return_cmd[bank]),
        .return_blocked_o  (bank_return_blocked[bank]),
        .return_code_o     (bank_return_code[bank]),
        .return_pop_i      (bank_return_pop[bank]),
        .sleep_idle_i      (sleep_idle_i),
        .wake_i            (bank_wake_i[bank]),
        .group_gate_i      (group_gate_i),
        .clk_en_o          (bank_clk_en_o[bank]),
        .asleep_o          (bank_asleep_o[bank])
    );
  end

  assign bankq_free_o   = bank_free;
  assign wr_cmd_ready_o = bank_write_ready;

  // ===========================================================================
  // Buffer read for writes
  // ===========================================================================
  // One write starts per cycle. A request that is not taken keeps its bank
  // until the buffer accepts it, so the request stays stable.
  logic  [ BANKS-1:0] write_grant;
  logic  [BANK_W-1:0] write_grant_index;
  logic               write_grant_valid;
  logic               write_lock_q;
  bank_t              write_lock_bank_q;
  logic  [ BANKS-1:0] write_lock_onehot_q;
  bank_t              write_bank;
  logic  [ BANKS-1:0] write_bank_onehot;
  logic               write_start;

  blr_rr_arb #(
      .N(BANKS)
  ) u_write_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (bank_write_request),
      .advance_i    (write_start),
      .grant_o      (write_grant),
      .grant_index_o(write_grant_index),
      .grant_valid_o(write_grant_valid)
  );

  assign write_bank        = write_lock_q ? write_lock_bank_q : write_grant_index;
  assign write_bank_onehot = write_lock_q ? write_lock_onehot_q : write_grant;
  assign dbuf_rd_valid_o   = write_lock_q || write_grant_valid;
  assign dbuf_rd_id_o      = bank_head[write_bank].id;
  assign write_start       = dbuf_rd_valid_o && dbuf_rd_ready_i;

  assign bank_write_start  = write_bank_onehot & {BANKS{write_start}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_lock_q        <= 1'b0;
      write_lock_bank_q   <= '0;
      write_lock_onehot_q <= '0;
    end else begin
      write_lock_q        <= dbuf_rd_valid_o && !dbuf_rd_ready_i;
      write_lock_bank_q   <= write_bank;
      write_lock_onehot_q <= write_bank_onehot;
    end
  end

  // ===========================================================================
  // Write pipeline
  // ===========================================================================
  // Buffer data arrives two cycles after the request and is encoded into
  // the shared write data register. The bank writes its macro next cycle.
  logic  [ GRANULES-1:0][GRAN_CW-1:0] write_code;
  logic                               write_stage3_valid_q;
  logic  [HOME_ID_W-1:0]              write_stage3_id_q;
  bank_t                              write_stage3_bank_q;

  for (genvar granule = 0; granule < GRANULES; granule++) begin : g_encode
    blr_secded72_enc u_encode (
        .data_i    (dbuf_rd_data_i[granule*GRAN_W+:GRAN_W]),
        .poison_i  (dbuf_rd_poison_i[granule]),
        .codeword_o(write_code[granule])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_stage1_valid_q <= 1'b0;
      write_stage2_valid_q <= 1'b0;
      write_stage3_valid_q <= 1'b0;
    end else begin
      write_stage1_valid_q <= write_start;
      write_stage2_valid_q <= write_stage1_valid_q;
      write_stage3_valid_q <= write_stage2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_start) begin
      write_stage1_bank_q <= write_bank;
      write_stage1_cmd_q  <= bank_head[write_bank];
    end
    if (write_stage1_valid_q) begin
      write_stage2_bank_q <= write_stage1_bank_q;
      write_stage2_cmd_q  <= write_stage1_cmd_q;
    end
    if (write_stage2_valid_q) begin
      write_data_q        <= write_code;
      write_stage3_id_q   <= write_stage2_cmd_q.id;
      write_stage3_bank_q <= write_stage2_bank_q;
    end
  end

  // ===========================================================================
  // Read return
  // ===========================================================================
  // One bank result leaves per cycle, to the buffer or to the WBB, when that
  // output register is free or being taken. A check read goes to neither.
  // The arbiter picks among the waiting results without looking at the
  // output registers, and the pick leaves only when its register has room.
  // The readies come from the arbiters of the data buffer and the WBB, and
  // behind the arbiter they would steer the mux and decoder below.
  logic                   dbuf_out_valid_q;
  dbuf_wr_t               dbuf_out_q;
  bank_t                  dbuf_out_bank_q;
  logic                   wbb_out_valid_q;
  wbb_fill_t              wbb_out_q;
  logic                   dbuf_slot_free;
  logic                   wbb_slot_free;
  logic      [ BANKS-1:0] return_grant;
  logic      [BANK_W-1:0] return_index;
  logic                   return_pick;
  logic                   return_room;
  logic                   return_valid;

  assign dbuf_slot_free = !dbuf_out_valid_q || dbuf_wr_ready_i;
  assign wbb_slot_free  = !wbb_out_valid_q || wbb_fill_ready_i;

  blr_rr_arb #(
      .N(BANKS)
  ) u_return_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (bank_return_valid),
      .advance_i    (1'b1),
      .grant_o      (return_grant),
      .grant_index_o(return_index),
      .grant_valid_o(return_pick)
  );

  always_comb begin
    unique case (bank_return_cmd[return_index].op)
      BANK_READ_WBB: return_room = wbb_slot_free;
      BANK_CHECK:    return_room = 1'b1;
      default:       return_room = dbuf_slot_free;
    endcase
  end

  assign return_valid    = return_pick && return_room;
  assign bank_return_pop = return_grant & {BANKS{return_room}};

  // ===========================================================================
  // Decode
  // ===========================================================================
  bank_cmd_t                            return_cmd;
  logic                                 return_blocked;
  logic      [ LINE_CW-1:0]             return_code;
  logic      [GRANULES-1:0][GRAN_W-1:0] read_data;
  logic      [GRANULES-1:0]             read_corrected;
  logic      [GRANULES-1:0]             read_uncorrectable;
  logic      [GRANULES-1:0]             read_stored_poison;
  logic      [GRANULES-1:0][       7:0] read_syndrome;
  logic      [GRANULES-1:0]             read_poison;

  assign return_cmd     = bank_return_cmd[return_index];
  assign return_blocked = bank_return_blocked[return_index];
  assign return_code    = bank_return_code[return_index];

  for (genvar granule = 0; granule < GRANULES; granule++) begin : g_decode
    blr_secded72_dec u_decode (
        .codeword_i     (return_code[granule*GRAN_CW+:GRAN_CW]),
        .data_o         (read_data[granule]),
        .corrected_o    (read_corrected[granule]),
        .uncorrectable_o(read_uncorrectable[granule]),
        .poison_o       (read_stored_poison[granule]),
        .syndrome_o     (read_syndrome[granule])
    );
  end

  assign read_poison = read_uncorrectable | read_stored_poison | {GRANULES{return_blocked}};

  // ===========================================================================
  // Output registers
  // ===========================================================================
  logic return_to_wbb, return_to_dbuf, return_to_check;

  assign return_to_wbb   = return_cmd.op == BANK_READ_WBB;
  assign return_to_check = return_cmd.op == BANK_CHECK;
  assign return_to_dbuf  = !return_to_wbb && !return_to_check;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbuf_out_valid_q <= 1'b0;
      wbb_out_valid_q  <= 1'b0;
    end else begin
      if (return_valid && return_to_dbuf) begin
        dbuf_out_valid_q <= 1'b1;
      end else if (dbuf_wr_ready_i) begin
        dbuf_out_valid_q <= 1'b0;
      end
      if (return_valid && return_to_wbb) begin
        wbb_out_valid_q <= 1'b1;
      end else if (wbb_fill_ready_i) begin
        wbb_out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (return_valid && return_to_dbuf) begin
      dbuf_out_q <= '{
          id: return_cmd.id,
          src: FILL_ARRAY,
          be: '1,
          poison: read_poison,
          data: read_data
      };
      dbuf_out_bank_q <= return_index;
    end
    if (return_valid && return_to_wbb) begin
      wbb_out_q <= '{idx: return_cmd.wbb_idx, poison: read_poison, data: read_data};
    end
  end

  assign dbuf_wr_valid_o  = dbuf_out_valid_q;
  assign dbuf_wr_o        = dbuf_out_q;
  assign wbb_fill_valid_o = wbb_out_valid_q;
  assign wbb_fill_o       = wbb_out_q;

  // ===========================================================================
  // Done pulses
  // ===========================================================================
  // Each pulse is reported on the lane of the bank that produced it
  id_pulse_t [BANKS-1:0] rd_done_q;
  id_pulse_t [BANKS-1:0] wr_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_done_q <= '0;
      wr_done_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        rd_done_q[bank].valid <= dbuf_out_valid_q && dbuf_wr_ready_i &&
                                 dbuf_out_bank_q == bank_t'(bank);
        rd_done_q[bank].id <= dbuf_out_q.id;
        wr_done_q[bank].valid <= write_stage3_valid_q && write_stage3_bank_q == bank_t'(bank);
        wr_done_q[bank].id <= write_stage3_id_q;
      end
    end
  end

  assign rd_done_o = rd_done_q;
  assign wr_done_o = wr_done_q;

  // ===========================================================================
  // Error report
  // ===========================================================================
  // One report per line read. An uncorrectable granule outranks a corrected
  // one, and the lowest such granule gives the syndrome. The outcome of a
  // check read goes to the scrub instead, which logs it with the line
  // address. A granule stored as poison is not an error.
  err_report_t  err_d;
  err_report_t  err_q;
  scrub_check_t check_d;
  scrub_check_t check_q;

  always_comb begin
    err_d = '0;
    if (return_valid) begin
      for (int granule = GRANULES - 1; granule >= 0; granule--) begin
        if (read_corrected[granule]) begin
          err_d.etype    = ERR_DATA_CE;
          err_d.syndrome = read_syndrome[granule];
        end
      end
      for (int granule = GRANULES - 1; granule >= 0; granule--) begin
        if (read_uncorrectable[granule]) begin
          err_d.etype    = ERR_DATA_UE;
          err_d.syndrome = read_syndrome[granule];
        end
      end
      if (return_blocked) begin
        err_d.etype    = ERR_DATA_UE;
        err_d.syndrome = '0;
      end
      // A scrub repair's re-read finds the error that the scrub has logged
      if (return_cmd.quiet && (err_d.etype == ERR_DATA_CE)) err_d.etype = ERR_NONE;
      err_d.valid = err_d.etype != ERR_NONE;
      err_d.set   = {return_cmd.row, bank_t'(return_index)};
      err_d.way   = return_cmd.way;
    end

    check_d               = '0;
    check_d.valid         = return_valid && return_to_check;
    check_d.set           = err_d.set;
    check_d.way           = err_d.way;
    check_d.corrected     = err_d.etype == ERR_DATA_CE;
    check_d.uncorrectable = err_d.etype == ERR_DATA_UE;
    check_d.syndrome      = err_d.syndrome;
    if (return_to_check) err_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q   <= '0;
      check_q <= '0;
    end else begin
      err_q   <= err_d;
      check_q <= check_d;
    end
  end

  assign err_o   = err_q;
  assign check_o = check_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef BLR_NO_SVA
  logic [BANKS-1:0] free_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_past_q <= '0;
    end else begin
      free_past_q <= bankq_free_o;
    end
  end
`endif

  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(CmdValidKnown, {pass_cmd_valid_i, wr_cmd_valid_i})
  `BLR_ASSERT_KNOWN(ReadyKnown, {dbuf_rd_ready_i, dbuf_wr_ready_i, wbb_fill_ready_i})
  `BLR_ASSERT(PassCmdReserved, |pass_cmd_valid_i |-> free_past_q[pass_cmd_bank_i])
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_write_check
    `BLR_ASSERT(WrCmdHeld,
                wr_cmd_valid_i[bank] && !wr_cmd_ready_o[bank] |=> wr_cmd_valid_i[bank] && $stable(
                    wr_cmd_i[bank]
                ))
  end
  `BLR_ASSERT(DbufReadHeld, dbuf_rd_valid_o && !dbuf_rd_ready_i |=> dbuf_rd_valid_o && $stable
                            (dbuf_rd_id_o))
  `BLR_ASSERT(DbufWriteHeld, dbuf_wr_valid_o && !dbuf_wr_ready_i |=> dbuf_wr_valid_o && $stable
                             (dbuf_wr_o))
  `BLR_ASSERT(WbbFillHeld, wbb_fill_valid_o && !wbb_fill_ready_i |=> wbb_fill_valid_o && $stable
                           (wbb_fill_o))
  `BLR_ASSERT(BufferDataOnTime, write_stage2_valid_q |-> dbuf_rd_data_valid_i)
  `BLR_ASSERT(NoStrayBufferData, dbuf_rd_data_valid_i |-> write_stage2_valid_q)
  `BLR_ASSERT(LockedBankStillAsks, write_lock_q |-> bank_write_request[write_lock_bank_q])
  `BLR_ASSERT(CheckNotBlocked, return_valid && return_to_check |-> !return_blocked)
  `BLR_ASSERT(CheckOneOutcome, check_q.valid |-> !(check_q.corrected && check_q.uncorrectable))
  `BLR_ASSERT(CheckSilent, check_q.valid |-> !err_q.valid)
  `BLR_COVER(CorrectedRead, err_q.valid && err_q.etype == ERR_DATA_CE)
  `BLR_COVER(CheckCorrected, check_q.valid && check_q.corrected)
  `BLR_COVER(CheckUncorrectable, check_q.valid && check_q.uncorrectable)
  `BLR_COVER(UncorrectableRead, err_q.valid && err_q.etype == ERR_DATA_UE)
  `BLR_COVER(BothOutputsBusy, dbuf_out_valid_q && wbb_out_valid_q)
  `BLR_COVER(ReturnPickWaits, return_pick && !return_room)
  /* verilator lint_on SYNCASYNCNET */

endmodule
