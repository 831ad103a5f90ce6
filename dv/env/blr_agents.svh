// =============================================================================
// blr_agents.svh : cluster and I/O requester agents
// =============================================================================

longint tb_last_progress = 0;

// PartIDs that requests for a line named, and whether a StashWrite wrote it
logic [PARTS-1:0] parts_named[line_addr_t];
bit               stash_named[line_addr_t];

function automatic void note_request_part(line_addr_t la, req_op_e op, logic [PART_W-1:0] part);
  if (op == REQ_STASH_WRITE) begin
    stash_named[la] = 1'b1;
    return;
  end
  if (!parts_named.exists(la)) parts_named[la] = '0;
  parts_named[la][part] = 1'b1;
endfunction

class blr_req;
  int unsigned           txn;
  req_op_e               op;
  line_addr_t            la;
  int unsigned           slice;
  req_class_e            cls;
  bit                    allow_retry = 1'b1;
  bit                    store;
  logic [LINE_W-1:0]     data;
  logic [LINE_BYTES-1:0] be;
  logic [GRANULES-1:0]   poison;
  bit                    cancel;
  bit                    got_dbid;
  logic [NODE_W-1:0]     stash_tgt;
  bit                    partial;
  logic [PART_W-1:0]     part;
  blr_wr_rec             wr;
  bit                    expect_nderr;
  bit                    retried;
  longint                t_issue;
endclass

// =============================================================================
// Common request bookkeeping, Retry and PCrdGrant
// =============================================================================
virtual class blr_requester extends blr_node;

  blr_tb_cfg             cfg;
  blr_mesh               mesh;
  blr_scoreboard         sb;
  string                 name;
  blr_req                by_txn[int unsigned];
  int unsigned           free_txn[$];
  blr_req                retry_q[4][2][$];
  int                    pcrd[4][2];
  longint                completed;
  longint                done_by_op[16];
  longint                retry_acks;
  longint                pcrd_grants;
  longint                latency_sum;

  // CompAcks kept back by a test, so that a home ID stays live
  bit                    hold_ack;
  rspi_flit_t            held_ack[$];
  int unsigned           held_ack_slice[$];

  function new(blr_tb_cfg cfg, blr_mesh mesh, blr_scoreboard sb, int unsigned node_id, string name);
    this.cfg     = cfg;
    this.mesh    = mesh;
    this.sb      = sb;
    this.node_id = node_id;
    this.name    = name;
    reset();
  endfunction

  virtual function void reset();
    by_txn.delete();
    free_txn.delete();
    for (int t = 0; t < 256; t++) free_txn.push_back(t);
    for (int s = 0; s < 4; s++)
      for (int c = 0; c < 2; c++) begin
        retry_q[s][c].delete();
        pcrd[s][c] = 0;
      end
    hold_ack = 1'b0;
    held_ack.delete();
    held_ack_slice.delete();
  endfunction

  function void release_acks();
    hold_ack = 1'b0;
    foreach (held_ack[i]) mesh.send_rspi(held_ack_slice[i], held_ack[i]);
    held_ack.delete();
    held_ack_slice.delete();
  endfunction

  function int unsigned outstanding();
    return by_txn.size();
  endfunction

  function blr_req new_req(req_op_e op, line_addr_t la);
    blr_req r = new();
    r.op    = op;
    r.la    = la;
    r.slice = cfg.slice_of(la);
    r.cls   = (op == REQ_WRITE_BACK || op == REQ_EVICT) ? CLASS_EVICTION : CLASS_NORMAL;
    r.be    = '1;
    return r;
  endfunction

  function void issue(blr_req r);
    if (node_id < CLUSTERS)
      foreach (by_txn[t])
        if (by_txn[t].la == r.la)
          tb_error($sformatf("%s: %s for 0x%011h issued while its %s (txn %0d, retried %0b) is outstanding, against requester rule 1",
                             name, r.op.name(), r.la, by_txn[t].op.name(), t, by_txn[t].retried));
    r.txn     = free_txn.pop_front();
    r.t_issue = tb_cycle;
    by_txn[r.txn] = r;
    send(r);
  endfunction

  function void send(blr_req r);
    req_flit_t f;
    f.opcode      = r.op;
    f.src_id      = node_id;
    f.txn_id      = r.txn;
    f.addr        = r.la;
    f.part_id     = r.part;
    f.allow_retry = r.allow_retry;
    f.stash_tgt   = r.stash_tgt;
    f.partial     = r.partial;
    note_request_part(r.la, r.op, r.part);
    mesh.send_req(f);
  endfunction

  function void finish(blr_req r);
    by_txn.delete(r.txn);
    free_txn.push_back(r.txn);
    completed++;
    done_by_op[r.op]++;
    latency_sum += tb_cycle - r.t_issue;
    tb_last_progress = tb_cycle;
  endfunction

  function void send_ack(int unsigned s, logic [HOME_ID_W-1:0] dbid);
    rspi_flit_t a;
    a.opcode = RSPI_COMP_ACK;
    a.src_id = node_id;
    a.txn_id = dbid;
    a.resp   = ST_I;
    a.pull   = 1'b0;
    if (hold_ack) begin
      held_ack.push_back(a);
      held_ack_slice.push_back(s);
    end else mesh.send_rspi(s, a);
  endfunction

  function bit check_src(int unsigned s, logic [NODE_W-1:0] tgt, logic [NODE_W-1:0] src, string what);
    if (tgt != node_id || src != cfg.slice_base + s) begin
      tb_error($sformatf("%s: %s from slice %0d has tgt %0d src %0d", name, what, s, tgt, src));
      return 0;
    end
    return 1;
  endfunction

  virtual function void on_rsp(int unsigned s, rsp_flit_t f);
    blr_req r;
    if (!check_src(s, f.tgt_id, f.src_id, f.opcode.name())) return;
    if (f.opcode == RSP_PCRD_GRANT) begin
      pcrd_grants++;
      if (retry_q[s][f.pcrd_class].size()) begin
        r = retry_q[s][f.pcrd_class].pop_front();
        r.allow_retry = 1'b0;
        send(r);
      end else pcrd[s][f.pcrd_class]++;
      return;
    end
    if (!by_txn.exists(f.txn_id)) begin
      tb_error($sformatf("%s: %s from slice %0d for txn %0d, which is not outstanding",
                         name, f.opcode.name(), s, f.txn_id));
      return;
    end
    r = by_txn[f.txn_id];
    if (r.slice != s)
      tb_error($sformatf("%s: %s for line 0x%011h from slice %0d, not its home %0d",
                         name, f.opcode.name(), r.la, s, r.slice));
    if (f.opcode == RSP_RETRY_ACK) begin
      retry_acks++;
      r.retried = 1'b1;
      if (!r.allow_retry) tb_error($sformatf("%s: RetryAck to a resend (txn %0d)", name, r.txn));
      if (f.pcrd_class != r.cls) tb_error($sformatf("%s: RetryAck class %0d for %s", name, f.pcrd_class, r.op.name()));
      if (pcrd[s][r.cls] > 0) begin
        pcrd[s][r.cls]--;
        r.allow_retry = 1'b0;
        send(r);
      end else retry_q[s][r.cls].push_back(r);
      return;
    end
    if (f.opcode inside {RSP_COMP, RSP_COMP_DBID, RSP_DBID} && f.dbid >= TRACKERS && !r.expect_nderr)
      tb_error($sformatf("%s: %s dbid %0d is not a tracker", name, f.opcode.name(), f.dbid));
    if (r.expect_nderr) begin
      if (f.opcode != RSP_COMP || f.resp_err != RESP_NDERR)
        tb_error($sformatf("%s: illegal %s answered by %s %s", name, r.op.name(), f.opcode.name(), f.resp_err.name()));
      finish(r);
      done_line(r);
      return;
    end
    if (f.resp_err != RESP_OK)
      tb_error($sformatf("%s: %s for %s has resp_err %s", name, f.opcode.name(), r.op.name(), f.resp_err.name()));
    handle_rsp(s, r, f);
  endfunction

  pure virtual function void handle_rsp(int unsigned s, blr_req r, rsp_flit_t f);
  pure virtual function void done_line(blr_req r);

  // Illegal request: expects Comp with NDERR
  function void issue_illegal(logic [3:0] op, line_addr_t la);
    blr_req r = new_req(req_op_e'(op), la);
    r.expect_nderr = 1'b1;
    issue(r);
  endfunction

endclass

// =============================================================================
// Cluster with a MESI private cache
// =============================================================================
class blr_cluster extends blr_requester;

  int unsigned           idx;
  line_state_e           st[line_addr_t];
  logic [LINE_W-1:0]     cdata[line_addr_t];
  logic [GRANULES-1:0]   cpois[line_addr_t];
  logic [PART_W-1:0]     cpart[line_addr_t];
  line_addr_t            slots[int unsigned][$];
  blr_req                by_line[line_addr_t];
  line_addr_t            pulls[int unsigned];
  bit                    ever_held[line_addr_t];
  longint                dirty_snoop_at[line_addr_t];
  logic [HOME_ID_W-1:0]  last_dbid[line_addr_t];

  blr_cluster            peers[CLUSTERS];

  // CBWriteData kept back by a test, so that a WriteBack holds its tracker
  bit                    hold_cb_data;
  dati_flit_t            held_cb[$];
  int unsigned           held_cb_slice[$];

  // Workload
  int unsigned           mode;
  line_addr_t            pool[$];
  line_addr_t            stream_next;
  int unsigned           stream_step = 1;
  longint                loads;
  longint                local_hits;
  longint                stores_done;
  longint                pulls_done;
  longint                declines;
  longint                snoops_seen[3];
  longint                wb_cancelled;
  longint                cu_data;
  longint                poison_seen;
  longint                shared_grants;

  localparam int unsigned MODE_IDLE   = 0;
  localparam int unsigned MODE_RANDOM = 1;
  localparam int unsigned MODE_READS  = 2;
  localparam int unsigned MODE_STREAM = 3;

  function new(blr_tb_cfg cfg, blr_mesh mesh, blr_scoreboard sb, int unsigned idx);
    super.new(cfg, mesh, sb, idx, $sformatf("cluster %0d", idx));
    this.idx = idx;
  endfunction

  virtual function void reset();
    super.reset();
    st.delete();
    cdata.delete();
    cpois.delete();
    cpart.delete();
    slots.delete();
    by_line.delete();
    pulls.delete();
    ever_held.delete();
    last_dbid.delete();
    hold_cb_data = 1'b0;
    held_cb.delete();
    held_cb_slice.delete();
  endfunction

  function void release_cb_data();
    hold_cb_data = 1'b0;
    foreach (held_cb[i]) mesh.send_dati(held_cb_slice[i], held_cb[i]);
    held_cb.delete();
    held_cb_slice.delete();
  endfunction

  // ===========================================================================
  // Cache state
  // ===========================================================================
  function line_state_e state_of(line_addr_t la);
    return st.exists(la) ? st[la] : ST_I;
  endfunction

  function int unsigned cset(line_addr_t la);
    return int'((la ^ (la >> 9)) % cfg.c_sets);
  endfunction

  function void slot_del(line_addr_t la);
    int unsigned cs = cset(la);
    foreach (slots[cs][i])
      if (slots[cs][i] == la) begin
        slots[cs].delete(i);
        return;
      end
  endfunction

  function bit slot_held(line_addr_t la);
    int unsigned cs = cset(la);
    if (!slots.exists(cs)) return 0;
    foreach (slots[cs][i]) if (slots[cs][i] == la) return 1;
    return 0;
  endfunction

  function int unsigned slot_count(line_addr_t la);
    int unsigned cs = cset(la);
    return slots.exists(cs) ? slots[cs].size() : 0;
  endfunction

  function void set_state(line_addr_t la, line_state_e s, string when);
    if (s == ST_I) begin
      st.delete(la);
      cdata.delete(la);
      cpois.delete(la);
      cpart.delete(la);
    end else st[la] = s;
    sb.check_swmr(la, when);
  endfunction

  // Free a slot in the set of la, evicting a line if needed
  function bit make_room(line_addr_t la);
    line_addr_t cand[$];
    line_addr_t v;
    int unsigned cs = cset(la);
    if (slot_count(la) < cfg.c_ways) begin
      slots[cs].push_back(la);
      return 1;
    end
    foreach (slots[cs][i])
      if (!by_line.exists(slots[cs][i]) && st.exists(slots[cs][i])) cand.push_back(slots[cs][i]);
    if (cand.size() == 0 || free_txn.size() < 2) return 0;
    v = cand[urand(0, cand.size() - 1)];
    evict_line(v);
    slots[cs].push_back(la);
    return 1;
  endfunction

  // WriteBack and Evict carry the PartID of the request that filled the line
  function void evict_line(line_addr_t v);
    blr_req            r;
    logic [PART_W-1:0] part = cpart.exists(v) ? cpart[v] : idx[PART_W-1:0];
    if (st[v] == ST_M) begin
      r        = new_req(REQ_WRITE_BACK, v);
      r.data   = cdata[v];
      r.poison = cpois[v];
      r.part   = part;
      set_state(v, ST_I, "at WriteBack");
      slot_del(v);
      by_line[v] = r;
      issue(r);
    end else begin
      set_state(v, ST_I, "at clean drop");
      slot_del(v);
      if (cfg.evict_notice || chance(cfg.evict_pm)) begin
        r      = new_req(REQ_EVICT, v);
        r.part = part;
        by_line[v] = r;
        issue(r);
      end
    end
  endfunction

  // ===========================================================================
  // Accesses
  // ===========================================================================
  function bit access(line_addr_t la, bit is_store);
    blr_req      r;
    line_state_e s = state_of(la);
    if (by_line.exists(la) || outstanding() >= cfg.c_max_out || free_txn.size() < 2) return 0;
    foreach (pulls[k]) if (pulls[k] == la) return 0;
    if (!is_store) begin
      loads++;
      if (s != ST_I) begin
        local_hits++;
        sb.check_read(la, cdata[la], cpois[la], $sformatf("%s load hit", name));
        return 1;
      end
      if (!make_room(la)) return 0;
      r = new_req(REQ_READ_SHARED, la);
    end else begin
      if (s == ST_E || s == ST_M) begin
        do_store(la);
        return 1;
      end
      if (s == ST_S) r = new_req(REQ_CLEAN_UNIQUE, la);
      else begin
        if (!make_room(la)) return 0;
        r = new_req(REQ_READ_UNIQUE, la);
      end
      r.store = 1'b1;
    end
    r.part = idx[PART_W-1:0];
    by_line[la] = r;
    issue(r);
    return 1;
  endfunction

  function void do_store(line_addr_t la);
    int unsigned g = urand(0, GRANULES - 1);
    logic [63:0] v = {$urandom, $urandom};
    cdata[la][64*g+:64] = v;
    cpois[la][g] = 1'b0;
    set_state(la, ST_M, "at store");
    sb.store(la, g, v, idx);
    stores_done++;
  endfunction

  // Write back every dirty line and drop the rest
  function bit flush_one();
    foreach (st[la]) begin
      if (by_line.exists(la)) continue;
      if (outstanding() >= cfg.c_max_out || free_txn.size() < 2) return 1;
      evict_line(la);
      return 1;
    end
    return 0;
  endfunction

  // ===========================================================================
  // Snoops
  // ===========================================================================
  virtual function void on_snp(int unsigned s, snp_flit_t f);
    line_addr_t  la = f.addr;
    line_state_e cur = state_of(la);
    rspi_flit_t  rsp;
    bit          dirty = 1'b0;
    logic [LINE_W-1:0]   d;
    logic [GRANULES-1:0] p;

    if (f.src_id != cfg.slice_base + s || cfg.slice_of(la) != s)
      tb_error($sformatf("%s: snoop for 0x%011h from slice %0d src %0d", name, la, s, f.src_id));
    check_no_grant_in_flight(s, la);
    if (f.opcode <= SNP_STASH) snoops_seen[f.opcode]++;
    if (f.opcode == SNP_STASH) ever_held[la] = 1'b1;
    else if (!ever_held.exists(la) && !by_line.exists(la))
      tb_error($sformatf("%s: %s for 0x%011h, which it never held", name, f.opcode.name(), la));
    rsp.opcode = RSPI_SNP_RESP;
    rsp.src_id = node_id;
    rsp.txn_id = f.txn_id;
    rsp.resp   = ST_I;
    rsp.pull   = 1'b0;

    case (f.opcode)
      SNP_STASH: begin
        bit pending_pull = 1'b0;
        foreach (pulls[k]) if (pulls[k] == la) pending_pull = 1'b1;
        if (cur == ST_I && !by_line.exists(la) && !pending_pull && slot_count(la) < cfg.c_ways) begin
          slots[cset(la)].push_back(la);
          pulls[s * 256 + f.txn_id] = la;
          rsp.pull = 1'b1;
          pulls_done++;
        end else declines++;
      end
      SNP_SHARED, SNP_UNIQUE: begin
        if (cur == ST_M) begin
          dirty = 1'b1;
          d     = cdata[la];
          p     = cpois[la];
        end else if (cur == ST_I && by_line.exists(la) && by_line[la].op == REQ_WRITE_BACK
                     && !by_line[la].cancel) begin
          // Rule 7: the WriteBack data goes to the snoop, CBWriteData is cancelled
          dirty = 1'b1;
          d     = by_line[la].data;
          p     = by_line[la].poison;
          by_line[la].cancel = 1'b1;
          wb_cancelled++;
        end
        if (f.opcode == SNP_SHARED && cur != ST_I) begin
          rsp.resp = ST_S;
          set_state(la, ST_S, "at SnpShared");
        end else if (cur != ST_I) begin
          set_state(la, ST_I, "at SnpUnique");
          if (!by_line.exists(la)) slot_del(la);
        end
      end
      default: tb_error($sformatf("%s: snoop opcode %0d", name, f.opcode));
    endcase

    if (dirty) begin
      dati_flit_t df;
      dirty_snoop_at[la] = tb_cycle;
      df.opcode = DATI_SNP_RESP_DATA;
      df.src_id = node_id;
      df.txn_id = f.txn_id;
      df.resp   = rsp.resp;
      df.cancel = 1'b0;
      df.be     = '1;
      df.poison = p;
      df.data   = d;
      mesh.send_dati(s, df);
    end else mesh.send_rspi(s, rsp);
  endfunction

  // A snoop never overtakes a grant of the same line from the same home
  function void check_no_grant_in_flight(int unsigned s, line_addr_t la);
    dato_flit_t datos[$];
    rsp_flit_t  rsps[$];
    foreach (mesh.dato_stop[s][i]) datos.push_back(mesh.dato_stop[s][i].f);
    foreach (mesh.dato_q[s][i]) datos.push_back(mesh.dato_q[s][i].f);
    foreach (mesh.rsp_stop[s][i]) rsps.push_back(mesh.rsp_stop[s][i].f);
    foreach (mesh.rsp_q[s][i]) rsps.push_back(mesh.rsp_q[s][i].f);
    foreach (datos[i]) begin
      dato_flit_t d = datos[i];
      if (d.tgt_id != node_id) continue;
      if ((by_txn.exists(d.txn_id) && by_txn[d.txn_id].la == la)
          || (pulls.exists(s * 256 + d.dbid) && pulls[s * 256 + d.dbid] == la))
        tb_error($sformatf("%s: snoop for 0x%011h arrived while its CompData is in flight", name, la));
    end
    foreach (rsps[i]) begin
      rsp_flit_t r = rsps[i];
      if (r.tgt_id == node_id && r.opcode == RSP_COMP && by_txn.exists(r.txn_id)
          && by_txn[r.txn_id].la == la && by_txn[r.txn_id].op == REQ_CLEAN_UNIQUE)
        tb_error($sformatf("%s: snoop for 0x%011h arrived while its CleanUnique Comp is in flight", name, la));
    end
  endfunction

  // ===========================================================================
  // Responses
  // ===========================================================================
  virtual function void handle_rsp(int unsigned s, blr_req r, rsp_flit_t f);
    case (f.opcode)
      RSP_COMP: begin
        if (r.op == REQ_EVICT) begin
          finish(r);
          by_line.delete(r.la);
        end else if (r.op == REQ_CLEAN_UNIQUE) begin
          if (state_of(r.la) != ST_S)
            tb_error($sformatf("%s: Comp for CleanUnique of 0x%011h after its line was invalidated", name, r.la));
          else set_state(r.la, ST_E, "at CleanUnique Comp");
          send_ack(s, f.dbid);
          finish(r);
          by_line.delete(r.la);
          if (r.store && state_of(r.la) == ST_E) do_store(r.la);
        end else tb_error($sformatf("%s: Comp to %s", name, r.op.name()));
      end
      RSP_COMP_DBID: begin
        dati_flit_t df;
        if (r.op != REQ_WRITE_BACK) begin
          tb_error($sformatf("%s: CompDBIDResp to %s", name, r.op.name()));
          return;
        end
        df.opcode = DATI_CB_WRITE_DATA;
        df.src_id = node_id;
        df.txn_id = f.dbid;
        df.resp   = ST_I;
        df.cancel = r.cancel;
        df.be     = '1;
        df.poison = r.cancel ? '0 : r.poison;
        df.data   = r.cancel ? '0 : r.data;
        if (hold_cb_data) begin
          held_cb.push_back(df);
          held_cb_slice.push_back(s);
        end else mesh.send_dati(s, df);
        finish(r);
        by_line.delete(r.la);
      end
      default: tb_error($sformatf("%s: %s to %s", name, f.opcode.name(), r.op.name()));
    endcase
  endfunction

  virtual function void done_line(blr_req r);
    if (by_line.exists(r.la) && by_line[r.la] == r) by_line.delete(r.la);
  endfunction

  virtual function void on_dat(int unsigned s, dato_flit_t f);
    blr_req      r;
    line_addr_t  la;
    int unsigned key = s * 256 + f.dbid;
    if (!check_src(s, f.tgt_id, f.src_id, "CompData")) return;
    if (f.resp_err != ((f.poison != '0) ? RESP_DERR : RESP_OK))
      tb_error($sformatf("%s: CompData from slice %0d txn %0d dbid %0d (%s) resp_err %s with poison %02h",
                         name, s, f.txn_id, f.dbid, describe(s, f), f.resp_err.name(), f.poison));

    // Stash data
    if (pulls.exists(key) && f.txn_id == TXN_W'(f.dbid)) begin
      la = pulls[key];
      pulls.delete(key);
      if (f.grant != ST_E) tb_error($sformatf("%s: stash CompData grant %s", name, f.grant.name()));
      sb.check_read(la, f.data, f.poison, $sformatf("%s stash pull", name));
      install(la, ST_E, f, idx[PART_W-1:0]);
      send_ack(s, f.dbid);
      tb_last_progress = tb_cycle;
      return;
    end

    if (!by_txn.exists(f.txn_id)) begin
      tb_error($sformatf("%s: CompData for txn %0d, which is not outstanding", name, f.txn_id));
      return;
    end
    r = by_txn[f.txn_id];
    if (f.dbid >= TRACKERS) tb_error($sformatf("%s: CompData dbid %0d", name, f.dbid));
    if (r.slice != s || !(r.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE})) begin
      tb_error($sformatf("%s: CompData from slice %0d to %s of 0x%011h", name, s, r.op.name(), r.la));
      return;
    end
    if (r.op == REQ_READ_SHARED ? !(f.grant inside {ST_S, ST_E}) : f.grant != ST_E)
      tb_error($sformatf("%s: %s of 0x%011h granted %s", name, r.op.name(), r.la, f.grant.name()));
    sb.check_read(r.la, f.data, f.poison, $sformatf("%s %s", name, r.op.name()));
    sb.note_read_served(r.la, r.t_issue, f.data);
    last_dbid[r.la] = f.dbid;
    if (r.op == REQ_CLEAN_UNIQUE) cu_data++;
    if (f.poison != '0) poison_seen++;
    if (f.grant == ST_S) shared_grants++;
    install(r.la, f.grant, f, r.part);
    send_ack(s, f.dbid);
    finish(r);
    by_line.delete(r.la);
    if (r.store) do_store(r.la);
  endfunction

  function string describe(int unsigned s, dato_flit_t f);
    if (pulls.exists(s * 256 + f.dbid) && f.txn_id == TXN_W'(f.dbid))
      return $sformatf("stash of 0x%011h", pulls[s * 256 + f.dbid]);
    if (by_txn.exists(f.txn_id)) begin
      blr_req r = by_txn[f.txn_id];
      string  dirty = "";
      for (int c = 0; c < CLUSTERS; c++)
        if (peers[c] != null && peers[c].dirty_snoop_at.exists(r.la) && peers[c].dirty_snoop_at[r.la] >= r.t_issue)
          dirty = {dirty, $sformatf(", SnpRespData from cluster %0d at %0d", c, peers[c].dirty_snoop_at[r.la])};
      return $sformatf("%s of 0x%011h issued at %0d%s", r.op.name(), r.la, r.t_issue, dirty);
    end
    return "unknown request";
  endfunction

  // A stash pull has no request of its own, so the line takes the cluster's
  // own partition
  function void install(line_addr_t la, line_state_e g, dato_flit_t f, logic [PART_W-1:0] part);
    if (!slot_held(la)) tb_error($sformatf("%s: fill of 0x%011h without a slot", name, la));
    cdata[la] = f.data;
    cpois[la] = f.poison;
    cpart[la] = part;
    ever_held[la] = 1'b1;
    set_state(la, g, "at CompData");
  endfunction

  // ===========================================================================
  // Stimulus per cycle
  // ===========================================================================
  function void step();
    line_addr_t la;
    case (mode)
      MODE_RANDOM: if (pool.size() && chance(cfg.c_issue_pm))
        void'(access(pool[urand(0, pool.size() - 1)], chance(cfg.store_pm)));
      MODE_READS: for (int n = 0; n < 2; n++)
        if (pool.size()) void'(access(pool[urand(0, pool.size() - 1)], 1'b0));
      MODE_STREAM: for (int n = 0; n < 2; n++)
        if (access(stream_next, 1'b0)) stream_next += stream_step;
      default: ;
    endcase
  endfunction

endclass

class blr_cluster_view extends blr_cache_view;
  blr_cluster c;
  function new(blr_cluster c);
    this.c = c;
  endfunction
  virtual function line_state_e state_of(line_addr_t la);
    return c.state_of(la);
  endfunction
  virtual function logic [LINE_W-1:0] data_of(line_addr_t la);
    return c.cdata.exists(la) ? c.cdata[la] : '0;
  endfunction
  virtual function logic [GRANULES-1:0] poison_of(line_addr_t la);
    return c.cpois.exists(la) ? c.cpois[la] : '0;
  endfunction
endclass

// =============================================================================
// I/O agent: WriteUnique and StashWrite
// =============================================================================
class blr_io_agent extends blr_requester;

  int unsigned           busy_line[line_addr_t];
  line_addr_t            pool[$];
  bit                    active;
  longint                writes_done;

  function new(blr_tb_cfg cfg, blr_mesh mesh, blr_scoreboard sb, int unsigned node_id);
    super.new(cfg, mesh, sb, node_id, "io agent");
  endfunction

  virtual function void reset();
    super.reset();
    busy_line.delete();
  endfunction

  // be all ones gives a full write; stash_tgt < 0 gives a WriteUnique
  function bit write(line_addr_t la, logic [LINE_BYTES-1:0] be, int stash_tgt,
                     logic [GRANULES-1:0] poison = '0);
    blr_req r;
    if (free_txn.size() == 0) return 0;
    r = new_req(stash_tgt < 0 ? REQ_WRITE_UNIQUE : REQ_STASH_WRITE, la);
    r.be        = be;
    r.partial   = (be != '1);
    r.data      = rand_line();
    r.poison    = poison;
    r.stash_tgt = stash_tgt < 0 ? '0 : NODE_W'(stash_tgt);
    r.part      = 5'd1;
    busy_line[la]++;
    issue(r);
    return 1;
  endfunction

  function logic [LINE_BYTES-1:0] rand_be();
    logic [LINE_BYTES-1:0] be = {$urandom, $urandom};
    if (be == '1) be[0] = 1'b0;
    return be;
  endfunction

  virtual function void on_snp(int unsigned s, snp_flit_t f);
    tb_error($sformatf("io agent snooped for 0x%011h", f.addr));
  endfunction

  virtual function void on_dat(int unsigned s, dato_flit_t f);
    tb_error($sformatf("io agent received CompData for txn %0d", f.txn_id));
  endfunction

  virtual function void handle_rsp(int unsigned s, blr_req r, rsp_flit_t f);
    case (f.opcode)
      RSP_DBID: begin
        dati_flit_t df;
        if (r.got_dbid || !(r.op inside {REQ_WRITE_UNIQUE, REQ_STASH_WRITE})) begin
          tb_error($sformatf("io agent: DBIDResp to %s txn %0d", r.op.name(), r.txn));
          return;
        end
        r.got_dbid  = 1'b1;
        r.wr        = new();
        r.wr.la     = r.la;
        r.wr.data   = r.data;
        r.wr.be     = r.be;
        r.wr.poison = r.poison;
        sb.add_pending(r.wr);
        df.opcode = DATI_WRITE_DATA;
        df.src_id = node_id;
        df.txn_id = f.dbid;
        df.resp   = ST_I;
        df.cancel = 1'b0;
        df.be     = r.be;
        df.poison = r.poison;
        df.data   = r.data;
        mesh.send_dati(s, df);
      end
      RSP_COMP: begin
        if (!r.got_dbid) begin
          tb_error($sformatf("io agent: Comp before DBIDResp for 0x%011h", r.la));
          return;
        end
        sb.complete_write(r.wr);
        finish(r);
        done_line(r);
        writes_done++;
      end
      default: tb_error($sformatf("io agent: %s to %s", f.opcode.name(), r.op.name()));
    endcase
  endfunction

  virtual function void done_line(blr_req r);
    if (!busy_line.exists(r.la)) return;
    busy_line[r.la] = busy_line[r.la] - 1;
    if (busy_line[r.la] == 0) busy_line.delete(r.la);
  endfunction

  function void step();
    line_addr_t la;
    int         tgt;
    if (!active || pool.size() == 0 || !chance(cfg.io_issue_pm) || outstanding() >= 16) return;
    la = pool[urand(0, pool.size() - 1)];
    if (busy_line.exists(la)) return;
    tgt = -1;
    if (chance(cfg.stash_pm)) tgt = chance(900) ? int'(urand(0, CLUSTERS - 1)) : int'(cfg.io_node + 1);
    void'(write(la, chance(cfg.partial_pm) ? rand_be() : '1, tgt));
  endfunction

endclass

// =============================================================================
// Requester rule 1 at the slice ports
// =============================================================================
// A cluster's request for a line is outstanding from its arrival on REQ in
// until the slice sends its last response. A RetryAck does not end it, and its
// resend (allow_retry clear, any TxnID) takes it over. Because the fabric
// delays both directions, a request that arrives before the last response of
// an earlier one of the same cluster and line has left the slice was sent
// before the cluster could have seen that response.
class blr_rule1_entry;
  req_op_e    op;
  req_class_e cls;
  line_addr_t la;
  int         node;
  int         slice;
  bit         retried;
  longint     t_arrive;
endclass

class blr_rule1_monitor;

  blr_tb_cfg       cfg;
  blr_rule1_entry  live[int unsigned];
  blr_rule1_entry  by_line[longint];
  int              grants[int unsigned];
  bit              offers[int unsigned];

  // Statistics
  longint          requests;
  longint          retries;
  longint          resends;
  longint          ended;
  longint          violations;

  // Flags that a self-check expects, counted instead of failing the test
  int              expected;
  longint          expected_seen;
  string           last_flag;

  function new(blr_tb_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void reset();
    live.delete();
    by_line.delete();
    grants.delete();
    offers.delete();
  endfunction

  function int unsigned key(int unsigned s, int unsigned node, int unsigned id);
    return s * 65536 + node * 256 + id;
  endfunction

  function longint line_key(int unsigned node, line_addr_t la);
    return (longint'(node) << 48) | longint'(la);
  endfunction

  function void flag(string msg);
    violations++;
    last_flag = msg;
    if (expected > 0) begin
      expected--;
      expected_seen++;
      $display("RULE1 expected flag [%0d] %s", tb_cycle, msg);
    end else tb_error({"requester rule 1: ", msg});
  endfunction

  // ===========================================================================
  // Port sampling, requests last so that a response leaving in the same cycle
  // never excuses a request that was already on its way
  // ===========================================================================
  function void observe(int unsigned s, virtual blr_slice_if v);
    if (v.rst_ni !== 1'b1) return;
    if (v.snp_valid === 1'b1) on_snp(s, v.snp_flit);
    for (int k = 0; k < RSP_IN_LANES; k++)
      if (v.rspi_valid[k] === 1'b1) on_rspi(s, v.rspi_flit[k]);
    if (v.req_valid === 1'b1) on_req(s, v.req_flit);
    if (v.rsp_valid === 1'b1) on_rsp(s, v.rsp_flit);
    if (v.dato_valid === 1'b1) on_dato(s, v.dato_flit);
  endfunction

  function void on_req(int unsigned s, req_flit_t f);
    blr_rule1_entry e;
    longint         lk = line_key(f.src_id, f.addr);
    int unsigned    k = key(s, f.src_id, f.txn_id);
    req_class_e     cls = (f.opcode inside {REQ_WRITE_BACK, REQ_EVICT}) ? CLASS_EVICTION : CLASS_NORMAL;
    if (f.src_id >= CLUSTERS) return;
    if (live.exists(k))
      flag($sformatf("cluster %0d reused txn %0d at slice %0d before its last response", f.src_id, f.txn_id, s));

    if (!f.allow_retry) begin
      int unsigned gk = s * 64 + f.src_id * 2 + cls;
      resends++;
      if (!grants.exists(gk) || grants[gk] == 0)
        flag($sformatf("cluster %0d resent %s for 0x%011h to slice %0d with no %s PCrdGrant", f.src_id,
                       f.opcode.name(), f.addr, s, cls.name()));
      else grants[gk]--;
      if (by_line.exists(lk) && by_line[lk].retried) begin
        e = by_line[lk];
        if (e.cls != cls)
          flag($sformatf("cluster %0d resent 0x%011h as %s, retried as %s", f.src_id, f.addr,
                         f.opcode.name(), e.op.name()));
        e.retried = 1'b0;
        e.op      = f.opcode;
        live[k]   = e;
        return;
      end
      if (by_line.exists(lk))
        flag($sformatf("cluster %0d resent %s for 0x%011h while its %s since %0d is live", f.src_id,
                       f.opcode.name(), f.addr, by_line[lk].op.name(), by_line[lk].t_arrive));
      else
        flag($sformatf("cluster %0d resent %s for 0x%011h, which received no RetryAck", f.src_id,
                       f.opcode.name(), f.addr));
    end else if (by_line.exists(lk)) begin
      string how = "outstanding";
      e = by_line[lk];
      if (e.retried) how = "retried and not yet resent";
      flag($sformatf("cluster %0d sent %s for 0x%011h to slice %0d while its %s since %0d is %s",
                     f.src_id, f.opcode.name(), f.addr, s, e.op.name(), e.t_arrive, how));
    end

    e          = new();
    e.op       = f.opcode;
    e.cls      = cls;
    e.la       = f.addr;
    e.node     = int'(f.src_id);
    e.slice    = int'(s);
    e.t_arrive = tb_cycle;
    live[k]    = e;
    if (!by_line.exists(lk)) by_line[lk] = e;
    requests++;
  endfunction

  function void finish(int unsigned k);
    blr_rule1_entry e = live[k];
    longint         lk = line_key(e.node, e.la);
    live.delete(k);
    if (by_line.exists(lk) && by_line[lk] == e) by_line.delete(lk);
    ended++;
  endfunction

  function void on_rsp(int unsigned s, rsp_flit_t f);
    int unsigned k = key(s, f.tgt_id, f.txn_id);
    if (f.tgt_id >= CLUSTERS) return;
    if (f.opcode == RSP_PCRD_GRANT) begin
      int unsigned gk = s * 64 + f.tgt_id * 2 + f.pcrd_class;
      if (!grants.exists(gk)) grants[gk] = 0;
      grants[gk]++;
      return;
    end
    if (!live.exists(k)) return;
    case (f.opcode)
      RSP_RETRY_ACK: begin
        live[k].retried = 1'b1;
        live.delete(k);
        retries++;
      end
      RSP_COMP, RSP_COMP_DBID: finish(k);
      default: ;
    endcase
  endfunction

  function void on_dato(int unsigned s, dato_flit_t f);
    int unsigned ok = key(s, f.tgt_id, int'(f.dbid));
    int unsigned k = key(s, f.tgt_id, f.txn_id);
    if (f.tgt_id >= CLUSTERS) return;
    if (offers.exists(ok) && f.txn_id == TXN_W'(f.dbid)) begin
      offers.delete(ok);
      return;
    end
    if (live.exists(k)) finish(k);
  endfunction

  function void on_snp(int unsigned s, snp_flit_t f);
    if (f.opcode == SNP_STASH && f.tgt_id < CLUSTERS) offers[key(s, f.tgt_id, int'(f.txn_id))] = 1'b1;
  endfunction

  // A declined SnpStash gets no CompData
  function void on_rspi(int unsigned s, rspi_flit_t f);
    int unsigned k = key(s, f.src_id, int'(f.txn_id));
    if (f.opcode == RSPI_SNP_RESP && !f.pull && offers.exists(k)) offers.delete(k);
  endfunction

  function void report();
    $display("RULE1 requests %0d, RetryAcks %0d, resends %0d, completed %0d, flags %0d (%0d expected)",
             requests, retries, resends, ended, violations, expected_seen);
  endfunction

endclass
