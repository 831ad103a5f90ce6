// =============================================================================
// blr_mesh.svh : behavioral mesh with mesh stops and credits
// =============================================================================

// Fabric node seen by the mesh
virtual class blr_node;
  int unsigned node_id;
  pure virtual function void on_snp(int unsigned slice, snp_flit_t f);
  pure virtual function void on_rsp(int unsigned slice, rsp_flit_t f);
  pure virtual function void on_dat(int unsigned slice, dato_flit_t f);
endclass

class blr_mesh;

  typedef struct { longint due; longint seq; req_flit_t f; } req_m_t;
  typedef struct { longint due; rspi_flit_t f; } rspi_m_t;
  typedef struct { longint due; dati_flit_t f; } dati_m_t;
  typedef struct { longint due; snp_flit_t  f; } snp_m_t;
  typedef struct { longint due; rsp_flit_t  f; } rsp_m_t;
  typedef struct { longint due; dato_flit_t f; } dato_m_t;

  localparam int unsigned CH_REQ  = 0;
  localparam int unsigned CH_RSPI = 1;
  localparam int unsigned CH_DATI = 2;
  localparam int unsigned CH_SNP  = 3;
  localparam int unsigned CH_RSP  = 4;
  localparam int unsigned CH_DATO = 5;

  // REQ lanes and their slots, as the specification gives them
  localparam int unsigned LANE_NEW            = 0;
  localparam int unsigned LANE_PRIORITY       = 1;
  localparam int unsigned NEW_LANE_SLOTS      = 16;
  localparam int unsigned PRIORITY_LANE_SLOTS = 8;

  blr_tb_cfg              cfg;
  virtual blr_slice_if    vif[4];
  blr_node                nodes[64];

  // Toward the slices, one REQ queue and credit count per lane
  req_m_t                 req_q[4][2][$];
  rspi_m_t                rspi_q[4][$];
  dati_m_t                dati_q[4][$];
  int                     crd_req[4][2];
  longint                 req_seq;
  int                     crd_rspi[4][2];
  int                     crd_dati[4];

  // From the slices: slots of the mesh stop, then the mesh
  snp_m_t                 snp_stop[4][$];
  rsp_m_t                 rsp_stop[4][$];
  dato_m_t                dato_stop[4][$];
  snp_m_t                 snp_q[4][$];
  rsp_m_t                 rsp_q[4][$];
  dato_m_t                dato_q[4][$];
  int                     held[4][3];
  int                     owed[4][3];
  longint                 last_due[4][6];

  int                     since_reset;
  bit                     hold_snp_crd[4];
  bit                     hold_rsp_crd[4];
  bit                     hold_dati[4];
  bit                     hold_snp_to[64];

  // Lane independence check: heads and credits seen by the drive phase
  bit                     head_ready[4][2];
  longint                 head_seq[4][2];
  int                     lane_credits[4][2];
  bit                     req_stalled[4];
  longint                 sent_seq[4];

  // Statistics and progress
  longint                 flits;
  longint                 dato_count[4];
  longint                 rsp_count[4][8];
  longint                 snp_count[4];
  longint                 bi_snoops;
  longint                 bank_reads[4][BANKS];
  bit                     measure = 1'b1;

  function new(blr_tb_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void reset();
    for (int s = 0; s < 4; s++) begin
      for (int l = 0; l < 2; l++) begin
        req_q[s][l].delete();
        crd_req[s][l] = 0;
      end
      rspi_q[s].delete();
      dati_q[s].delete();
      snp_stop[s].delete();
      rsp_stop[s].delete();
      dato_stop[s].delete();
      snp_q[s].delete();
      rsp_q[s].delete();
      dato_q[s].delete();
      crd_rspi[s][0] = 0;
      crd_rspi[s][1] = 0;
      crd_dati[s] = 0;
      for (int c = 0; c < 3; c++) begin
        held[s][c] = 0;
        owed[s][c] = cfg.out_slots;
      end
      for (int c = 0; c < 6; c++) last_due[s][c] = 0;
    end
  endfunction

  function void clear_counts();
    for (int s = 0; s < 4; s++) begin
      dato_count[s] = 0;
      snp_count[s]  = 0;
      for (int b = 0; b < BANKS; b++) bank_reads[s][b] = 0;
      for (int o = 0; o < 8; o++) rsp_count[s][o] = 0;
    end
  endfunction

  function longint due(int unsigned s, int unsigned ch);
    longint d = tb_cycle + cfg.lat + urand(0, cfg.jitter);
    if (d < last_due[s][ch]) d = last_due[s][ch];
    last_due[s][ch] = d;
    return d;
  endfunction

  function bit stall();
    return chance(cfg.bp_pm);
  endfunction

  function bit busy();
    for (int s = 0; s < cfg.slices; s++)
      if (req_q[s][LANE_NEW].size() || req_q[s][LANE_PRIORITY].size() || rspi_q[s].size() || dati_q[s].size() || snp_stop[s].size()
          || rsp_stop[s].size() || dato_stop[s].size() || snp_q[s].size() || rsp_q[s].size()
          || dato_q[s].size()) return 1;
    return 0;
  endfunction

  // ===========================================================================
  // Send from a node
  // ===========================================================================
  function void send_req(req_flit_t f);
    int unsigned s = cfg.slice_of(f.addr);
    req_q[s][lane_of(f)].push_back('{due(s, CH_REQ), req_seq++, f});
  endfunction

  // Eviction requests and resends go on the priority lane
  function int unsigned lane_of(req_flit_t f);
    if (f.opcode inside {REQ_WRITE_BACK, REQ_EVICT} || !f.allow_retry) return LANE_PRIORITY;
    return LANE_NEW;
  endfunction

  // The lane whose head is due and holds a credit, the older head when both
  // do, -1 when neither. A head without a credit never holds back the other
  // lane.
  function int req_pick(int unsigned s);
    int pick = -1;
    for (int l = 0; l < 2; l++)
      if (req_q[s][l].size() && req_q[s][l][0].due <= tb_cycle && crd_req[s][l] > 0 &&
          (pick < 0 || req_q[s][l][0].seq < req_q[s][pick][0].seq)) pick = l;
    return pick;
  endfunction

  function void send_rspi(int unsigned s, rspi_flit_t f);
    rspi_q[s].push_back('{due(s, CH_RSPI), f});
  endfunction

  function void send_dati(int unsigned s, dati_flit_t f);
    dati_q[s].push_back('{due(s, CH_DATI), f});
  endfunction

  // ===========================================================================
  // Drive phase, after the rising edge
  // ===========================================================================
  function void drive();
    if (vif[0].rst_ni !== 1'b1) since_reset = 0;
    else since_reset++;
    for (int s = 0; s < cfg.slices; s++) begin
      virtual blr_slice_if v = vif[s];
      rspi_flit_t lanes[2];
      logic [1:0] lane_valid;

      // Requests, one per cycle on a credit of the request's own lane
      v.req_valid = 1'b0;
      note_heads(s);
      begin
        int l = req_pick(s);
        req_stalled[s] = l >= 0 && stall();
        if (l >= 0 && !req_stalled[s]) begin
          sent_seq[s] = req_q[s][l][0].seq;
          v.req_flit  = req_q[s][l][0].f;
          v.req_valid = 1'b1;
          if (measure && v.req_flit.opcode == REQ_READ_SHARED)
            bank_reads[s][bank_of(set_of(v.req_flit.addr))]++;
          crd_req[s][l]--;
          void'(req_q[s][l].pop_front());
          flits++;
        end
      end

      // Responses, two lanes in random order
      lane_valid = '0;
      for (int n = 0; n < 2; n++) begin
        int unsigned l = (n + urand(0, 1)) % 2;
        if (lane_valid[l]) l = 1 - l;
        if (rspi_q[s].size() && rspi_q[s][0].due <= tb_cycle && crd_rspi[s][l] > 0 && !stall()) begin
          lanes[l]      = rspi_q[s][0].f;
          lane_valid[l] = 1'b1;
          crd_rspi[s][l]--;
          void'(rspi_q[s].pop_front());
          flits++;
        end
      end
      v.rspi_valid = lane_valid;
      if (lane_valid[0]) v.rspi_flit[0] = lanes[0];
      if (lane_valid[1]) v.rspi_flit[1] = lanes[1];

      // Data
      v.dati_valid = 1'b0;
      if (!hold_dati[s] && dati_q[s].size() && dati_q[s][0].due <= tb_cycle && crd_dati[s] > 0 &&
          !stall()) begin
        v.dati_flit  = dati_q[s][0].f;
        v.dati_valid = 1'b1;
        crd_dati[s]--;
        void'(dati_q[s].pop_front());
        flits++;
      end

      // Credits of the mesh stop buffers
      v.snp_crd  = give_credit(s, 0);
      v.rsp_crd  = give_credit(s, 1);
      v.dato_crd = give_credit(s, 2);
    end
  endfunction

  // Heads that are due and hold a credit of their lane, before the pick
  function void note_heads(int unsigned s);
    for (int l = 0; l < 2; l++) begin
      lane_credits[s][l] = crd_req[s][l];
      head_ready[s][l]   = req_q[s][l].size() != 0 && req_q[s][l][0].due <= tb_cycle && crd_req[s][l] > 0;
      head_seq[s][l]     = req_q[s][l].size() != 0 ? req_q[s][l][0].seq : -1;
    end
  endfunction

  // Section 3 makes the two REQ lanes independent channels: a request that
  // holds a credit of its lane never waits behind a request of the other
  // lane. One flit crosses the port per cycle, so a head with a credit may
  // only wait for an older request that holds a credit of its own lane, or
  // for a stall of the whole stop. The lane of the flit is taken from the
  // flit on the port, not from the queue it left.
  function void check_lanes(int unsigned s, virtual blr_slice_if v);
    int sent = -1;
    if (v.rst_ni !== 1'b1) return;
    if (v.req_valid === 1'b1) begin
      sent = int'(lane_of(v.req_flit));
      if (lane_credits[s][sent] <= 0)
        tb_error($sformatf("slice %0d: REQ flit sent on the %s lane with no credit of that lane", s,
                           sent == LANE_NEW ? "new" : "priority"));
    end
    for (int l = 0; l < 2; l++) begin
      if (!head_ready[s][l] || sent == l || req_stalled[s]) continue;
      if (sent < 0)
        tb_error($sformatf("slice %0d: %s-lane head holds a credit and the REQ port idles", s,
                           l == LANE_NEW ? "new" : "priority"));
      else if (sent_seq[s] > head_seq[s][l])
        tb_error($sformatf("slice %0d: %s-lane head holds a credit and waits behind a younger request of the other lane",
                           s, l == LANE_NEW ? "new" : "priority"));
    end
  endfunction

  function logic give_credit(int unsigned s, int unsigned ch);
    // The slice leaves reset on the second edge after rst_ni rises, so the
    // first credit it can count is the one sampled on the third
    if (since_reset < 3 || owed[s][ch] == 0 || stall()) return 1'b0;
    if (ch == 0 && hold_snp_crd[s]) return 1'b0;
    if (ch == 1 && hold_rsp_crd[s]) return 1'b0;
    owed[s][ch]--;
    held[s][ch]++;
    return 1'b1;
  endfunction

  // ===========================================================================
  // Sample phase, before the next rising edge
  // ===========================================================================
  function void sample();
    for (int s = 0; s < cfg.slices; s++) begin
      virtual blr_slice_if v = vif[s];

      check_lanes(s, v);

      // Inbound credits
      if (v.rst_ni !== 1'b1 && (v.req_crd !== 2'b00 || v.dati_crd === 1'b1 || v.rspi_crd !== 2'b00))
        tb_error($sformatf("slice %0d returns a credit in reset", s));
      if (v.req_crd[LANE_NEW] === 1'b1) crd_req[s][LANE_NEW]++;
      if (v.req_crd[LANE_PRIORITY] === 1'b1) crd_req[s][LANE_PRIORITY]++;
      if (v.rspi_crd[0] === 1'b1) crd_rspi[s][0]++;
      if (v.rspi_crd[1] === 1'b1) crd_rspi[s][1]++;
      if (v.dati_crd === 1'b1) crd_dati[s]++;
      if (crd_req[s][LANE_NEW] > NEW_LANE_SLOTS || crd_req[s][LANE_PRIORITY] > PRIORITY_LANE_SLOTS
          || crd_rspi[s][0] > RSP_IN_SLOTS || crd_rspi[s][1] > RSP_IN_SLOTS
          || crd_dati[s] > DAT_IN_SLOTS)
        tb_error($sformatf("slice %0d returned more credits than it has slots", s));

      // Outbound flits
      if (v.snp_valid === 1'b1) begin
        take(s, 0, "SNP");
        snp_stop[s].push_back('{tb_cycle + urand(1, 2), v.snp_flit});
        if (measure) snp_count[s]++;
        if (v.snp_flit.txn_id >= HOME_ID_W'(TRACKERS)) bi_snoops++;
      end
      if (v.rsp_valid === 1'b1) begin
        take(s, 1, "RSP");
        rsp_stop[s].push_back('{tb_cycle + urand(1, 2), v.rsp_flit});
        if (measure) rsp_count[s][v.rsp_flit.opcode]++;
      end
      if (v.dato_valid === 1'b1) begin
        take(s, 2, "DAT");
        dato_stop[s].push_back('{tb_cycle + urand(1, 2), v.dato_flit});
        if (measure) dato_count[s]++;
      end
    end

    // Injection into the mesh frees the stop's slot and owes its credit
    for (int s = 0; s < cfg.slices; s++) begin
      if (snp_stop[s].size() && snp_stop[s][0].due <= tb_cycle && !stall()) begin
        snp_q[s].push_back('{due(s, CH_SNP), snp_stop[s].pop_front().f});
        owed[s][0]++;
      end
      if (rsp_stop[s].size() && rsp_stop[s][0].due <= tb_cycle && !stall()) begin
        rsp_q[s].push_back('{due(s, CH_RSP), rsp_stop[s].pop_front().f});
        owed[s][1]++;
      end
      if (dato_stop[s].size() && dato_stop[s][0].due <= tb_cycle && !stall()) begin
        dato_q[s].push_back('{due(s, CH_DATO), dato_stop[s].pop_front().f});
        owed[s][2]++;
      end
    end

    // Delivery to the nodes
    for (int s = 0; s < cfg.slices; s++) begin
      for (int n = 0; n < 2; n++) begin
        if (snp_q[s].size() && snp_q[s][0].due <= tb_cycle && !stall()) begin
          int i = next_snp(s);
          if (i >= 0) begin
            snp_flit_t f = snp_q[s][i].f;
            snp_q[s].delete(i);
            node_of(f.tgt_id, "SNP").on_snp(s, f);
          end
        end
        if (rsp_q[s].size() && rsp_q[s][0].due <= tb_cycle && !stall()) begin
          rsp_flit_t f = rsp_q[s].pop_front().f;
          node_of(f.tgt_id, "RSP").on_rsp(s, f);
        end
        if (dato_q[s].size() && dato_q[s][0].due <= tb_cycle && !stall()) begin
          dato_flit_t f = dato_q[s].pop_front().f;
          node_of(f.tgt_id, "DAT").on_dat(s, f);
        end
      end
    end
  endfunction

  // Snoops to a held node wait in the mesh while those to other nodes pass
  // them. The stall draw above is made as before, so seeds keep their
  // traffic when no node is held.
  function int next_snp(int unsigned s);
    foreach (snp_q[s][i]) begin
      if (snp_q[s][i].due > tb_cycle) return -1;
      if (!hold_snp_to[snp_q[s][i].f.tgt_id]) return i;
    end
    return -1;
  endfunction

  function void take(int unsigned s, int unsigned ch, string name);
    flits++;
    if (held[s][ch] == 0) tb_error($sformatf("slice %0d sends %s without a credit", s, name));
    else held[s][ch]--;
  endfunction

  function blr_node node_of(logic [NODE_W-1:0] id, string ch);
    if (nodes[id] == null) begin
      tb_error($sformatf("%s flit to node %0d, which does not exist", ch, id));
      return nodes[cfg.io_node];
    end
    return nodes[id];
  endfunction

endclass
