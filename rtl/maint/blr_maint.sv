// =============================================================================
// blr_maint.sv : maintenance engine, sweep, drain, flush and scrub
// =============================================================================

`include "blr_assert.svh"

module blr_maint
  import blr_pkg::*;
  import blr_maint_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Maintenance passes to the pick arbiter
    output logic  maint_pick_valid_o,
    output pick_t maint_pick_o,
    input  logic  maint_pick_ready_i,

    // Pass outcome and tracker state
    /* verilator lint_off UNUSEDSIGNAL */
    // The engine reads the ID and the replay and revisit flags only
    input pass_result_t pass_result_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         tracker_idle_i,

    // Transactions that operation 4 waits for
    input logic [   HOME_IDS-1:0] bi_live_i,
    input logic [WBB_ENTRIES-1:0] wbb_free_i,
    input logic [ AXI_WR_TRK-1:0] wr_live_i,

    output logic init_done_o,

    // Software operations
    input  logic                    maint_start_i,
    input  maint_op_e               maint_op_i,
    input  logic       [PART_W-1:0] maint_part_i,
    input  line_addr_t              maint_addr_i,
    input  set_t                    maint_set_i,
    input  way_t                    maint_way_i,
    output logic                    maint_ready_o,
    output logic                    maint_busy_o,
    output logic                    maint_done_o,
    output logic                    sw_busy_o,

    // Power controller
    input  logic                  drain_req_i,
    input  logic [WAY_GROUPS-1:0] drain_groups_i,
    output logic                  drain_done_o,
    input  logic                  flush_req_i,
    output logic                  flush_done_o,
    input  logic                  init_req_i,

    // Patrol scrub
    input  logic                             scrub_en_i,
    input  logic         [SCRUB_INTVL_W-1:0] scrub_interval_i,
    input  logic                             scrub_hold_i,
    input  scrub_line_t                      scrub_line_i,
    input  scrub_check_t                     scrub_check_i,
    output err_report_t                      scrub_err_o,

    // Repair of a corrected line
    output logic       repair_valid_o,
    output line_addr_t repair_addr_o,
    input  logic       repair_ready_i
);

  localparam set_t LastSet = set_t'(SETS - 1);

  // ===========================================================================
  // Job start
  // ===========================================================================
  maint_job_e  job_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The first set is needed at the start only
  maint_walk_t walk_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        init_pending_q;
  logic        init_done_q;
  logic        drain_done_q;
  logic        flush_done_q;
  logic        walk_end;
  logic        sw_flush;
  logic        job_end;
  logic        scrub_on_port;
  logic        job_aborted;

  logic        start_init, start_flush, start_drain, start_sw, sw_ready;
  maint_job_e  start_job;
  maint_walk_t start_walk;

  // Initialization goes first, then the power controller's requests. The
  // register block presents a command only with maint_ready_o, so a drain
  // request that rises in the same cycle holds the command back instead of
  // dropping it.
  assign start_init  = (job_q == JOB_NONE) && init_pending_q;
  assign start_flush = (job_q == JOB_NONE) && !init_pending_q && init_done_q && flush_req_i &&
      !flush_done_q;
  assign start_drain = (job_q == JOB_NONE) && !init_pending_q && init_done_q && !flush_req_i &&
      drain_req_i && !drain_done_q;
  assign sw_ready = (job_q == JOB_NONE) && !init_pending_q && init_done_q && !flush_req_i &&
      !(drain_req_i && !drain_done_q);
  assign start_sw = sw_ready && maint_start_i && (maint_op_i != MAINT_NONE);

  always_comb begin
    start_job  = JOB_NONE;
    start_walk = '{sel: MSEL_ALL, arg: '0, first: '0, last: LastSet};
    if (start_init) begin
      start_job      = JOB_INIT;
      start_walk.sel = MSEL_INIT;
    end else if (start_flush) begin
      start_job = JOB_FLUSH;
    end else if (start_drain) begin
      start_job      = JOB_DRAIN;
      start_walk.sel = MSEL_GROUPS;
      start_walk.arg = tag_t'(drain_groups_i);
    end else if (start_sw) begin
      start_job = JOB_SW;
      unique case (maint_op_i)
        MAINT_ADDR: begin
          start_walk.sel   = MSEL_LINE;
          start_walk.arg   = tag_of(maint_addr_i);
          start_walk.first = set_of(maint_addr_i);
          start_walk.last  = set_of(maint_addr_i);
        end
        MAINT_SET_WAY: begin
          start_walk.sel   = MSEL_WAY;
          start_walk.arg   = tag_t'(maint_way_i);
          start_walk.first = maint_set_i;
          start_walk.last  = maint_set_i;
        end
        MAINT_PART: begin
          start_walk.sel = MSEL_PART;
          start_walk.arg = tag_t'(maint_part_i);
        end
        default: begin
          start_walk.sel = MSEL_ALL;
        end
      endcase
    end
  end

  // ===========================================================================
  // Set walk
  // ===========================================================================
  // Sets leave the cursor one per cycle. A pass that leaves lines behind, or
  // is replayed, returns its set to the revisit FIFO, which goes ahead of the
  // cursor. MAINT_SLOTS bounds the sets in circulation, so the FIFO never
  // fills and the walk never waits for memory before the next set.
  set_t                    cursor_q;
  logic                    walk_open_q;
  logic                    offer_valid_q;
  set_t                    offer_set_q;
  logic [MAINT_SLOT_W-1:0] inflight_q;
  logic                    stop;

  logic                    take, take_job, take_scrub, result_mine, revisit_push, slot_free;
  logic                    load_fifo, load_walk;
  logic                    fifo_in_ready, fifo_out_valid, fifo_pop;
  set_t                    fifo_out_set;
  logic [MAINT_SLOT_W-1:0] fifo_count;
  logic [MAINT_SLOT_W+1:0] circulating;

  assign take = maint_pick_valid_o && maint_pick_ready_i;
  assign result_mine = pass_result_i.valid && (pass_result_i.id >= HOME_ID_W'(HOME_IDS)) &&
      (pass_result_i.id < maint_id(maint_sel_e'(MAINT_SELS - 1)) + 1'b1);
  assign revisit_push = result_mine && (pass_result_i.replay || pass_result_i.revisit) && !stop;

  // A drain or flush whose request drops stops at once. The offered pass
  // cannot be withdrawn, so it goes on, and its revisit is dropped.
  assign stop = ((job_q == JOB_DRAIN) && !drain_req_i) || ((job_q == JOB_FLUSH) && !flush_req_i);

  assign circulating = (MAINT_SLOT_W + 2)'(fifo_count) + (MAINT_SLOT_W + 2)'(inflight_q) +
      (MAINT_SLOT_W + 2)'(offer_valid_q);
  assign slot_free = !offer_valid_q || take_job;
  assign load_fifo = slot_free && fifo_out_valid && !stop;
  assign load_walk = slot_free && !fifo_out_valid && walk_open_q && !stop &&
      (circulating < (MAINT_SLOT_W + 2)'(MAINT_SLOTS));
  assign fifo_pop = fifo_out_valid && (load_fifo || stop);

  // The result carries the home ID only, so the set of each pass travels
  // alongside the pipeline, which returns every result PASS_LATENCY cycles
  // after the pick.
  logic [PASS_LATENCY-1:0] track_valid_q;
  set_t [PASS_LATENCY-1:0] track_set_q;
  set_t                    result_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_q <= '0;
      track_set_q   <= '0;
    end else begin
      track_valid_q <= {track_valid_q[PASS_LATENCY-2:0], take_job};
      track_set_q   <= {track_set_q[PASS_LATENCY-2:0], offer_set_q};
    end
  end

  assign result_set = track_set_q[PASS_LATENCY-1];

  blr_fifo #(
      .WIDTH(SET_W),
      .DEPTH(MAINT_SLOTS)
  ) u_revisit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (revisit_push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (result_set),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_out_set),
      .count_o    (fifo_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_q      <= '0;
      walk_open_q   <= 1'b0;
      offer_valid_q <= 1'b0;
      offer_set_q   <= '0;
      inflight_q    <= '0;
    end else begin
      if (start_job != JOB_NONE) begin
        cursor_q    <= start_walk.first;
        walk_open_q <= 1'b1;
      end else if (stop) begin
        walk_open_q <= 1'b0;
      end else if (load_walk) begin
        cursor_q    <= cursor_q + 1'b1;
        walk_open_q <= cursor_q != walk_q.last;
      end

      if (load_fifo) begin
        offer_valid_q <= 1'b1;
        offer_set_q   <= fifo_out_set;
      end else if (load_walk) begin
        offer_valid_q <= 1'b1;
        offer_set_q   <= cursor_q;
      end else if (take_job) begin
        offer_valid_q <= 1'b0;
      end

      inflight_q <= inflight_q + MAINT_SLOT_W'(take_job) - MAINT_SLOT_W'(result_mine);
    end
  end

  // ===========================================================================
  // Job state
  // ===========================================================================
  logic                      walk_idle;
  logic                      settled;
  logic [FLUSH_SETTLE_W-1:0] settle_q;
  logic                      walked_q;

  assign walk_idle = !walk_open_q && !offer_valid_q && (inflight_q == '0) && (fifo_count == '0) &&
      (start_job == JOB_NONE);
  assign settled = walk_idle && walked_q && (settle_q == '0);

  // ===========================================================================
  // Operation 4 completion
  // ===========================================================================
  // Each step takes a mask of the live BIs, WBB entries or write trackers and
  // clears a bit once that one has been seen free. The write trackers are
  // taken last because an entry frees only after its data has left for one,
  // so every line written back by the walk or by its BIs is in a captured
  // tracker or has had its B response. Later traffic is not waited for.
  flush_wait_e                   fwait_q;
  logic        [   HOME_IDS-1:0] bi_wait_q;
  logic        [WBB_ENTRIES-1:0] wbb_wait_q;
  logic        [ AXI_WR_TRK-1:0] wr_wait_q;
  logic                          fwait_done;

  assign fwait_done = (fwait_q == FWAIT_WRITE) && (wr_wait_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwait_q    <= FWAIT_WALK;
      bi_wait_q  <= '0;
      wbb_wait_q <= '0;
      wr_wait_q  <= '0;
    end else begin
      bi_wait_q  <= bi_wait_q & bi_live_i;
      wbb_wait_q <= wbb_wait_q & ~wbb_free_i;
      wr_wait_q  <= wr_wait_q & wr_live_i;

      if ((start_job != JOB_NONE) || !sw_flush || job_end) begin
        fwait_q    <= FWAIT_WALK;
        bi_wait_q  <= '0;
        wbb_wait_q <= '0;
        wr_wait_q  <= '0;
      end else begin
        unique case (fwait_q)
          FWAIT_WALK: begin
            if (settled) begin
              fwait_q   <= FWAIT_BI;
              bi_wait_q <= bi_live_i;
            end
          end
          FWAIT_BI: begin
            if (bi_wait_q == '0) begin
              fwait_q    <= FWAIT_WBB;
              wbb_wait_q <= ~wbb_free_i;
            end
          end
          FWAIT_WBB: begin
            if (wbb_wait_q == '0) begin
              fwait_q   <= FWAIT_WRITE;
              wr_wait_q <= wr_live_i;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // A full flush ends once the BIs that it created have retired. The flush
  // for OFF also waits until no scrub pass is left on the port, and
  // operation 4 until its write-backs have their B responses.
  assign sw_flush = (job_q == JOB_SW) && (walk_q.sel == MSEL_ALL);
  assign walk_end = (job_q != JOB_NONE) && walk_idle &&
      ((job_q != JOB_FLUSH) || stop || (settled && tracker_idle_i));
  assign job_end = walk_end && ((job_q != JOB_FLUSH) || stop || !scrub_on_port) &&
      (!sw_flush || fwait_done);
  assign job_aborted = stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q          <= JOB_NONE;
      walk_q         <= '{sel: MSEL_INIT, arg: '0, first: '0, last: LastSet};
      init_pending_q <= 1'b1;
      init_done_q    <= 1'b0;
      drain_done_q   <= 1'b0;
      flush_done_q   <= 1'b0;
      settle_q       <= '0;
      walked_q       <= 1'b0;
    end else begin
      if (start_job != JOB_NONE) begin
        job_q    <= start_job;
        walk_q   <= start_walk;
        settle_q <= FLUSH_SETTLE_W'(FLUSH_SETTLE);
        walked_q <= 1'b0;
      end else if (job_end) begin
        job_q <= JOB_NONE;
      end else if (walk_idle) begin
        walked_q <= 1'b1;
        if (walked_q && (settle_q != '0)) settle_q <= settle_q - 1'b1;
      end

      if (init_req_i) begin
        init_pending_q <= 1'b1;
        init_done_q    <= 1'b0;
      end else if (start_init) begin
        init_pending_q <= 1'b0;
      end else if (job_end && (job_q == JOB_INIT)) begin
        init_done_q <= 1'b1;
      end

      if (!drain_req_i) drain_done_q <= 1'b0;
      else if (job_end && (job_q == JOB_DRAIN) && !job_aborted) drain_done_q <= 1'b1;

      if (!flush_req_i) flush_done_q <= 1'b0;
      else if (job_end && (job_q == JOB_FLUSH) && !job_aborted) flush_done_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Patrol scrub walk
  // ===========================================================================
  // One scrub pass is in flight at a time. A set with no line left costs a
  // pass and no wait. A lap that reads no line waits once at the wrap, so an
  // empty cache is not walked back to back.
  scrub_state_e                     scrub_state_q;
  set_t                             scrub_set_q;
  way_t                             scrub_way_q;
  logic         [SCRUB_INTVL_W-1:0] scrub_timer_q;
  logic                             scrub_lap_found_q;
  line_addr_t                       scrub_addr_q;
  way_t                             scrub_line_way_q;
  err_report_t                      scrub_err_q;

  logic scrub_open, scrub_run, scrub_result, scrub_last_way, scrub_wrap, scrub_read;
  logic scrub_offer, show_scrub;
  logic [SCRUB_INTVL_W-1:0] scrub_wait;
  set_t scrub_next_set;

  // The scrub shows no new pass from the flush for OFF until the sweep after
  // the wake has ended, because the pick is blocked at the end of the flush
  // and a pass left on the port would be taken before the sweep reaches it.
  assign scrub_open = init_done_q && !init_pending_q && !init_req_i && (job_q != JOB_INIT) &&
      !scrub_hold_i && !flush_req_i;
  assign scrub_run = scrub_en_i && scrub_open;
  assign scrub_result = pass_result_i.valid && (pass_result_i.id == SCRUB_ID);
  assign scrub_read = scrub_result && !pass_result_i.replay && pass_result_i.llc_hit;

  // The walk leaves the set after the way just read, or at once when the
  // pass found no line left in it.
  assign scrub_last_way = !scrub_read || (pass_result_i.way == way_t'(WAYS - 1));
  assign scrub_wrap = scrub_last_way && (scrub_set_q == LastSet);
  assign scrub_next_set = scrub_wrap ? '0 : scrub_set_q + 1'b1;

  // The interval runs from pick to pick.
  assign scrub_wait = (scrub_interval_i > SCRUB_INTVL_W'(SCRUB_LEAD)) ?
      scrub_interval_i - SCRUB_INTVL_W'(SCRUB_LEAD) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_state_q     <= SCRUB_IDLE;
      scrub_set_q       <= '0;
      scrub_way_q       <= '0;
      scrub_timer_q     <= '0;
      scrub_lap_found_q <= 1'b0;
      scrub_addr_q      <= '0;
      scrub_line_way_q  <= '0;
      scrub_err_q       <= '0;
    end else begin
      scrub_err_q <= '0;
      if (scrub_timer_q != '0) scrub_timer_q <= scrub_timer_q - 1'b1;

      unique case (scrub_state_q)
        SCRUB_IDLE: begin
          if (scrub_run && (scrub_timer_q == '0)) scrub_state_q <= SCRUB_OFFER;
        end

        // An offer that the port has not shown yet can still be dropped.
        SCRUB_OFFER: begin
          if (take_scrub) scrub_state_q <= SCRUB_PASS;
          else if (!scrub_en_i && !show_scrub) scrub_state_q <= SCRUB_IDLE;
        end

        // A replay or a busy way repeats the same position.
        SCRUB_PASS: begin
          if (scrub_result) begin
            scrub_state_q <= SCRUB_IDLE;
            if (scrub_read) begin
              scrub_state_q     <= SCRUB_CHECK;
              scrub_timer_q     <= scrub_wait;
              scrub_addr_q      <= scrub_line_i.addr;
              scrub_line_way_q  <= scrub_line_i.way;
              scrub_lap_found_q <= !scrub_wrap;
              scrub_way_q       <= scrub_last_way ? '0 : pass_result_i.way + 1'b1;
              if (scrub_last_way) scrub_set_q <= scrub_next_set;
            end else if (!pass_result_i.replay && !pass_result_i.revisit) begin
              scrub_way_q <= '0;
              scrub_set_q <= scrub_next_set;
              if (scrub_wrap) begin
                scrub_lap_found_q <= 1'b0;
                if (!scrub_lap_found_q) scrub_timer_q <= scrub_wait;
              end
            end
          end
        end

        // A corrected line is logged and sent for repair. An uncorrectable
        // one is logged only, and its granule stays poisoned.
        SCRUB_CHECK: begin
          if (scrub_check_i.valid) begin
            scrub_state_q <= scrub_check_i.corrected ? SCRUB_REPAIR : SCRUB_IDLE;
            if (scrub_check_i.corrected || scrub_check_i.uncorrectable) begin
              scrub_err_q.valid    <= 1'b1;
              scrub_err_q.etype    <= scrub_check_i.corrected ? ERR_DATA_CE : ERR_DATA_UE;
              scrub_err_q.addr     <= scrub_addr_q;
              scrub_err_q.set      <= scrub_check_i.set;
              scrub_err_q.way      <= scrub_check_i.way;
              scrub_err_q.syndrome <= scrub_check_i.syndrome;
            end
          end
        end

        SCRUB_REPAIR: begin
          if (repair_ready_i) scrub_state_q <= SCRUB_IDLE;
        end

        default: scrub_state_q <= SCRUB_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Port to the pick
  // ===========================================================================
  // Job passes go first. A scrub pass that has waited SCRUB_PATIENCE cycles
  // goes ahead of the next job pass. A pass on the port stays there until
  // the pick takes it.
  logic locked_q, locked_scrub_q, urgent;
  logic [SCRUB_PATIENCE_W-1:0] patience_q;

  assign scrub_offer = scrub_state_q == SCRUB_OFFER;
  assign urgent = patience_q == SCRUB_PATIENCE_W'(SCRUB_PATIENCE);
  assign show_scrub = locked_q ? locked_scrub_q :
      (scrub_offer && scrub_open && (!offer_valid_q || urgent));
  assign scrub_on_port = show_scrub && !take_scrub;
  assign take_job = take && !show_scrub;
  assign take_scrub = take && show_scrub;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q       <= 1'b0;
      locked_scrub_q <= 1'b0;
      patience_q     <= '0;
    end else begin
      locked_q       <= maint_pick_valid_o && !maint_pick_ready_i;
      locked_scrub_q <= show_scrub;
      if (!scrub_offer || take_scrub) patience_q <= '0;
      else if (!urgent) patience_q <= patience_q + 1'b1;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    maint_pick_o        = '0;
    maint_pick_o.valid  = offer_valid_q;
    maint_pick_o.kind   = (walk_q.sel == MSEL_INIT) ? PASS_INIT : PASS_MAINT;
    maint_pick_o.id     = maint_id(walk_q.sel);
    maint_pick_o.addr   = addr_of(walk_q.arg, offer_set_q);
    maint_pick_o.opcode = REQ_READ_SHARED;
    if (show_scrub) begin
      maint_pick_o.valid = scrub_offer;
      maint_pick_o.kind  = PASS_SCRUB;
      maint_pick_o.id    = SCRUB_ID;
      maint_pick_o.addr  = addr_of(tag_t'(scrub_way_q), scrub_set_q);
    end
  end

  assign maint_pick_valid_o = show_scrub ? scrub_offer : offer_valid_q;
  assign scrub_err_o        = scrub_err_q;
  assign repair_valid_o     = scrub_state_q == SCRUB_REPAIR;
  assign repair_addr_o      = scrub_addr_q;
  assign init_done_o        = init_done_q;
  assign maint_busy_o       = (job_q == JOB_SW) || (job_q == JOB_DRAIN) || (job_q == JOB_FLUSH);
  assign sw_busy_o          = job_q == JOB_SW;
  assign maint_ready_o      = sw_ready;
  assign maint_done_o       = job_end && (job_q == JOB_SW);
  assign drain_done_o       = drain_done_q && drain_req_i;
  assign flush_done_o       = flush_done_q && flush_req_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(ReadyKnown, maint_pick_ready_i)
  `BLR_ASSERT_KNOWN(ResultKnown, pass_result_i.valid)
  `BLR_ASSERT(PickStable,
              maint_pick_valid_o && !maint_pick_ready_i |=> maint_pick_valid_o && $stable
              (maint_pick_o))
  `BLR_ASSERT(PickIdUnowned, maint_pick_valid_o |-> maint_pick_o.id >= HOME_ID_W'(HOME_IDS))
  `BLR_ASSERT(PickSetMatches, maint_pick_valid_o |->
                             set_of(maint_pick_o.addr) == (show_scrub ? scrub_set_q : offer_set_q))
  `BLR_ASSERT(PickOnlyInJob, maint_pick_valid_o && !show_scrub |-> job_q != JOB_NONE)
  `BLR_ASSERT(RevisitAccepted, revisit_push |-> fifo_in_ready)
  `BLR_ASSERT(ResultHasPass, result_mine |-> inflight_q != '0)
  `BLR_ASSERT(CirculationBound, circulating <= (MAINT_SLOT_W + 2)'(MAINT_SLOTS))
  `BLR_ASSERT(WalkInRange, walk_open_q |-> cursor_q <= walk_q.last)
  `BLR_ASSERT(ResultOnTime, result_mine == track_valid_q[PASS_LATENCY-1])
  `BLR_ASSERT(DoneIsPulse, maint_done_o |=> !maint_done_o)
  `BLR_ASSERT(FlushWaitOnlyInFlush, fwait_q != FWAIT_WALK |-> sw_flush)
  `BLR_ASSERT(FlushWaitAfterWalk, fwait_q != FWAIT_WALK |-> walk_idle)
  `BLR_ASSERT(DrainDoneHeld, drain_done_o && drain_req_i |=> drain_done_o || !drain_req_i)
  `BLR_ASSERT(FlushDoneHeld, flush_done_o && flush_req_i |=> flush_done_o || !flush_req_i)
  `BLR_ASSERT(NoInitPassAfterSweep, init_done_o |-> !(maint_pick_valid_o &&
                                                     maint_pick_o.kind == PASS_INIT))
  `BLR_ASSERT(ScrubOfferHeld, show_scrub && !take_scrub |=> scrub_offer)
  `BLR_ASSERT(ScrubShownOnlyOffered, show_scrub |-> scrub_offer)
  `BLR_ASSERT(ScrubResultExpected, scrub_result |-> scrub_state_q == SCRUB_PASS)
  `BLR_ASSERT(ScrubLineWithRead, scrub_line_i.valid |-> scrub_read)
  `BLR_ASSERT(ScrubLineInSet, scrub_read |-> set_of(scrub_line_i.addr) == scrub_set_q &&
                                            scrub_line_i.way == pass_result_i.way &&
                                            pass_result_i.way >= scrub_way_q)
  `BLR_ASSERT(ScrubCheckExpected, scrub_check_i.valid |-> scrub_state_q == SCRUB_CHECK)
  `BLR_ASSERT(ScrubCheckMatches, scrub_check_i.valid |-> scrub_check_i.way == scrub_line_way_q &&
                                                      scrub_check_i.set == set_of(scrub_addr_q))
  `BLR_ASSERT(NoScrubAfterFlush, flush_done_o |-> !show_scrub)
  `BLR_ASSERT(ScrubNotInSweep,
              maint_pick_valid_o && maint_pick_o.kind == PASS_SCRUB |-> init_done_o)
  `BLR_ASSERT(RepairHeld, repair_valid_o && !repair_ready_i |=> repair_valid_o && $stable
                          (repair_addr_o))
  `BLR_ASSERT(ScrubErrorIsData,
              scrub_err_o.valid |-> scrub_err_o.etype inside {ERR_DATA_CE, ERR_DATA_UE})
  `BLR_COVER(ScrubUrgent, take_scrub && offer_valid_q)
  `BLR_COVER(ScrubRepairWaits, repair_valid_o && !repair_ready_i)
  `BLR_COVER(ScrubWrapped, scrub_result && scrub_wrap && !pass_result_i.replay)
  `BLR_COVER(SweepFinished, init_done_o && !$past(init_done_o))
  `BLR_COVER(RevisitUsed, load_fifo)
  `BLR_COVER(SoftwareDone, maint_done_o)
  `BLR_COVER(FlushWaitedForBi, fwait_q == FWAIT_BI && bi_wait_q != '0)
  `BLR_COVER(FlushWaitedForWbb, fwait_q == FWAIT_WBB && wbb_wait_q != '0)
  `BLR_COVER(FlushWaitedForWrite, fwait_q == FWAIT_WRITE && wr_wait_q != '0)
  `BLR_COVER(DrainDone, drain_done_o && !$past(drain_done_o))
  `BLR_COVER(FlushDone, flush_done_o && !$past(flush_done_o))
  `BLR_COVER(FlushAborted, job_end && job_aborted && job_q == JOB_FLUSH)
  /* verilator lint_on SYNCASYNCNET */

endmodule
