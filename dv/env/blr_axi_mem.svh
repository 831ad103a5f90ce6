// =============================================================================
// blr_axi_mem.svh : AXI4 memory subordinate with checks
// =============================================================================

class blr_axi_mem;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_addr_t          la;
    longint              due;
    logic [LINE_W-1:0]   data;
    logic [GRANULES-1:0] poison;
    logic [1:0]          resp;
  } xfer_t;

  blr_tb_cfg             cfg;
  blr_scoreboard         sb;
  virtual blr_slice_if   vif;
  int unsigned           slice;

  logic [LINE_W-1:0]     mem[line_addr_t];
  logic [GRANULES-1:0]   mem_poison[line_addr_t];

  xfer_t                 rd_pend[$];
  xfer_t                 aw_q[$];
  xfer_t                 w_q[$];
  xfer_t                 wr_pend[$];
  bit                    rd_id_busy[64];
  bit                    wr_id_busy[64];
  int unsigned           line_busy[line_addr_t];
  bit                    r_active;
  xfer_t                 r_cur;
  bit                    b_active;
  xfer_t                 b_cur;
  bit                    hold_writes;
  bit                    hold_aw;

  // Stray R and B beats whose ID has nothing outstanding
  logic [AXI_ID_W-1:0]   stray_rid[$];
  logic [AXI_ID_W-1:0]   stray_bid[$];
  bit                    r_stray;
  bit                    b_stray;
  longint                strays_taken;
  longint                stray_since;
  longint                stray_wait_max;

  longint                reads;
  longint                writes;
  longint                read_errors;
  longint                write_errors;
  int unsigned           rd_outstanding_max;

  function new(blr_tb_cfg cfg, blr_scoreboard sb, int unsigned slice);
    this.cfg   = cfg;
    this.sb    = sb;
    this.slice = slice;
  endfunction

  // Outstanding transfers are forgotten; the stored lines stay
  function void reset();
    rd_pend.delete();
    aw_q.delete();
    w_q.delete();
    wr_pend.delete();
    line_busy.delete();
    foreach (rd_id_busy[i]) rd_id_busy[i] = 0;
    foreach (wr_id_busy[i]) wr_id_busy[i] = 0;
    r_active = 0;
    b_active = 0;
    stray_rid.delete();
    stray_bid.delete();
    r_stray  = 0;
    b_stray  = 0;
  endfunction

  function bit busy();
    return rd_pend.size() || aw_q.size() || w_q.size() || wr_pend.size() || r_active || b_active;
  endfunction

  function logic [LINE_W-1:0] peek(line_addr_t la);
    return mem.exists(la) ? mem[la] : init_line(la);
  endfunction

  function logic [GRANULES-1:0] peek_poison(line_addr_t la);
    return mem_poison.exists(la) ? mem_poison[la] : '0;
  endfunction

  function longint due(int unsigned lat);
    return tb_cycle + lat + urand(0, cfg.mem_jitter);
  endfunction

  function bit check_line(line_addr_t la, string what);
    if (cfg.slice_of(la) != slice)
      tb_error($sformatf("memory %0d: %s for line 0x%011h of slice %0d", slice, what, la, cfg.slice_of(la)));
    if (line_busy.exists(la)) begin
      tb_error($sformatf("memory %0d: %s for line 0x%011h while another transfer to it is outstanding",
                         slice, what, la));
      return 0;
    end
    line_busy[la] = 1;
    return 1;
  endfunction

  function void line_done(line_addr_t la);
    line_busy.delete(la);
  endfunction

  // ===========================================================================
  // Drive phase
  // ===========================================================================
  function void drive();
    vif.arready = chance(cfg.ready_pm);
    vif.awready = !hold_aw && chance(cfg.ready_pm);
    vif.wready  = !hold_aw && chance(cfg.ready_pm);

    // Stray beats go ahead of the queued transfers
    if (!r_active && stray_rid.size()) begin
      r_cur.id = stray_rid.pop_front();
      if (rd_id_busy[r_cur.id]) tb_error($sformatf("memory %0d: stray RID %0d is outstanding", slice, r_cur.id));
      r_cur.data   = '0;
      r_cur.poison = '0;
      r_cur.resp   = 2'b00;
      r_stray      = 1;
      r_active     = 1;
      stray_since  = tb_cycle;
    end
    if (!b_active && stray_bid.size()) begin
      b_cur.id = stray_bid.pop_front();
      if (wr_id_busy[b_cur.id]) tb_error($sformatf("memory %0d: stray BID %0d is outstanding", slice, b_cur.id));
      b_cur.resp = 2'b00;
      b_stray    = 1;
      b_active   = 1;
      stray_since = tb_cycle;
    end

    // Read data, any ready transfer in any order
    if (!r_active) begin
      int pick[$];
      foreach (rd_pend[i]) if (rd_pend[i].due <= tb_cycle) pick.push_back(i);
      if (pick.size()) begin
        int i = pick[urand(0, pick.size() - 1)];
        r_cur = rd_pend[i];
        rd_pend.delete(i);
        r_cur.data   = peek(r_cur.la);
        r_cur.poison = peek_poison(r_cur.la);
        r_cur.resp   = 2'b00;
        if (chance(cfg.rerr_pm)) begin
          r_cur.resp = 2'b10;
          read_errors++;
          $display("NOTE [%0d] memory %0d: RRESP error for line 0x%011h", tb_cycle, slice, r_cur.la);
          sb.note_mem_poison(r_cur.la, '1);
        end else if (chance(cfg.poison_pm)) begin
          logic [GRANULES-1:0] m = GRANULES'(1) << urand(0, GRANULES - 1);
          r_cur.poison |= m;
          $display("NOTE [%0d] memory %0d: RUSER poison %02h for line 0x%011h", tb_cycle, slice, m, r_cur.la);
          sb.note_mem_poison(r_cur.la, m);
        end
        r_active = 1;
      end
    end
    vif.rvalid = r_active;
    vif.rid    = r_cur.id;
    vif.rdata  = r_cur.data;
    vif.rresp  = r_cur.resp;
    vif.rlast  = 1'b1;
    vif.ruser  = r_cur.poison;

    // Write responses
    if (!b_active && !hold_writes) begin
      int pick[$];
      foreach (wr_pend[i]) if (wr_pend[i].due <= tb_cycle) pick.push_back(i);
      if (pick.size()) begin
        int i = pick[urand(0, pick.size() - 1)];
        b_cur = wr_pend[i];
        wr_pend.delete(i);
        b_cur.resp = chance(cfg.berr_pm) ? 2'b10 : 2'b00;
        if (b_cur.resp == 2'b00) begin
          mem[b_cur.la]        = b_cur.data;
          mem_poison[b_cur.la] = b_cur.poison;
        end else begin
          write_errors++;
          $display("NOTE [%0d] memory %0d: BRESP error for line 0x%011h", tb_cycle, slice, b_cur.la);
          sb.mark_unknown(b_cur.la);
        end
        b_active = 1;
      end
    end
    vif.bvalid = b_active;
    vif.bid    = b_cur.id;
    vif.bresp  = b_cur.resp;
  endfunction

  // ===========================================================================
  // Sample phase
  // ===========================================================================
  function void sample();
    xfer_t x;
    if (vif.rst_ni !== 1'b1) return;

    if (vif.arvalid === 1'b1 && vif.arready) begin
      x.id = vif.arid;
      x.la = vif.araddr[PA_W-1:OFFSET_W];
      if (rd_id_busy[x.id]) tb_error($sformatf("memory %0d: read ID %0d reused while outstanding", slice, x.id));
      rd_id_busy[x.id] = 1;
      void'(check_line(x.la, "read"));
      x.due = due(cfg.rd_lat);
      rd_pend.push_back(x);
      sb.note_axi_read(x.la);
      reads++;
      if (rd_pend.size() > rd_outstanding_max) rd_outstanding_max = rd_pend.size();
      tb_last_progress = tb_cycle;
    end
    if (vif.awvalid === 1'b1 && vif.awready) begin
      x.id = vif.awid;
      x.la = vif.awaddr[PA_W-1:OFFSET_W];
      if (wr_id_busy[x.id]) tb_error($sformatf("memory %0d: write ID %0d reused while outstanding", slice, x.id));
      wr_id_busy[x.id] = 1;
      void'(check_line(x.la, "write"));
      aw_q.push_back(x);
      writes++;
    end
    if (vif.wvalid === 1'b1 && vif.wready) begin
      x.data   = vif.wdata;
      x.poison = vif.wuser;
      w_q.push_back(x);
    end
    while (aw_q.size() && w_q.size()) begin
      x        = aw_q.pop_front();
      x.data   = w_q[0].data;
      x.poison = w_q[0].poison;
      void'(w_q.pop_front());
      x.due    = due(cfg.wr_lat);
      wr_pend.push_back(x);
      sb.note_axi_write(x.la, x.data, x.poison);
    end

    if (r_active && r_stray && vif.rready === 1'b1) begin
      r_active = 0;
      r_stray  = 0;
      strays_taken++;
      if (tb_cycle - stray_since > stray_wait_max) stray_wait_max = tb_cycle - stray_since;
      tb_last_progress = tb_cycle;
    end else if (r_active && vif.rready === 1'b1) begin
      r_active = 0;
      rd_id_busy[r_cur.id] = 0;
      line_done(r_cur.la);
      tb_last_progress = tb_cycle;
    end
    if (b_active && b_stray && vif.bready === 1'b1) begin
      b_active = 0;
      b_stray  = 0;
      strays_taken++;
      if (tb_cycle - stray_since > stray_wait_max) stray_wait_max = tb_cycle - stray_since;
      tb_last_progress = tb_cycle;
    end else if (b_active && vif.bready === 1'b1) begin
      b_active = 0;
      wr_id_busy[b_cur.id] = 0;
      line_done(b_cur.la);
      sb.note_axi_write_done(b_cur.la);
      tb_last_progress = tb_cycle;
    end
  endfunction

endclass
