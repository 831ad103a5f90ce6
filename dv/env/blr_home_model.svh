// =============================================================================
// blr_home_model.svh : home grant and snoop-target model
// =============================================================================

// One accepted request in a line's order
class blr_home_entry;
  req_op_e             op;
  int                  cluster;
  line_addr_t          la;
  bit                  in_priority;
  bit                  decided;
  bit                  retried;
  bit                  done;
  int                  dbid = -1;
  longint              t_arrive;
  longint              t_answer = -1;
  longint              t_done;
  longint              t_sync = -1;
  bit                  got_data;
  line_state_e         grant;
  int                  stash_tgt = -1;
  bit                  pulled;
endclass

class blr_home_snoop;
  snp_op_e             op;
  int                  cluster;
  int unsigned         home_id;
  longint              t;
endclass

class blr_home_line;
  logic [CLUSTERS-1:0] held;
  logic [CLUSTERS-1:0] grace;
  blr_home_entry       q[$];
  blr_home_snoop       snp[$];
  blr_home_snoop       stash_sent[$];
  string               hist[$];

  function void note(string s);
    hist.push_back($sformatf("    [%0d] %s", tb_cycle, s));
    if (hist.size() > 24) void'(hist.pop_front());
  endfunction

  function string history();
    string s = "";
    foreach (hist[i]) s = {s, "\n", hist[i]};
    return s;
  endfunction

  function blr_home_line copy();
    blr_home_line c = new();
    c.held       = held;
    c.grace      = grace;
    c.q          = q;
    c.snp        = snp;
    c.stash_sent = stash_sent;
    return c;
  endfunction
endclass

class blr_home_model;

  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  blr_tb_cfg           cfg;
  blr_home_line        lines[line_addr_t];
  blr_home_entry       open[int unsigned];
  line_addr_t          stash_line[int unsigned];

  // Statistics
  longint              grants_checked;
  longint              grants_shared;
  longint              clean_unique_checked;
  longint              snoops_checked;
  longint              bi_snoops_checked;
  longint              grant_flags;
  longint              snoop_flags;
  longint              lane_pairs;
  longint              lane_swaps;

  // Trial resolution counts its findings instead of reporting them
  bit                  trial;
  int unsigned         trial_flags;

  function new(blr_tb_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void reset();
    lines.delete();
    open.delete();
    stash_line.delete();
  endfunction

  function int unsigned key(int unsigned s, logic [NODE_W-1:0] node, int unsigned id);
    return s * 65536 + int'(node) * 256 + id;
  endfunction

  function blr_home_line line_of(line_addr_t la);
    if (!lines.exists(la)) begin
      lines[la] = new();
      lines[la].held  = '0;
      lines[la].grace = '0;
    end
    return lines[la];
  endfunction

  // An uncorrectable SF error drops the line's entry, so the home grants as
  // if no cluster held it. The record of the line's holders ends with it.
  function void forget_holders(line_addr_t la);
    blr_home_line l = line_of(la);
    l.held  = '0;
    l.grace = '0;
    l.note("holders forgotten after an SF double error");
  endfunction

  function logic [CLUSTERS-1:0] bit_of(int c);
    logic [CLUSTERS-1:0] b = '0;
    if (c >= 0 && c < CLUSTERS) b[c] = 1'b1;
    return b;
  endfunction

  // ===========================================================================
  // Port monitor, after the outputs of the cycle have settled
  // ===========================================================================
  function void observe(int unsigned s, virtual blr_slice_if v);
    if (v.rst_ni !== 1'b1) return;
    if (v.snp_valid === 1'b1) on_snp(s, v.snp_flit);
    if (v.rsp_valid === 1'b1) on_rsp(s, v.rsp_flit);
    if (v.dato_valid === 1'b1) on_dato(s, v.dato_flit);
    if (v.req_valid === 1'b1) on_req(s, v.req_flit);
    for (int n = 0; n < RSP_IN_LANES; n++) if (v.rspi_valid[n] === 1'b1) on_rspi(s, v.rspi_flit[n]);
  endfunction

  function void on_req(int unsigned s, req_flit_t f);
    blr_home_entry e;
    int            c = f.src_id < CLUSTERS ? int'(f.src_id) : -1;

    // Answered with NDERR and no tracker, so never in the line's order
    if (int'(f.opcode) > int'(REQ_STASH_WRITE)) return;
    if (c < 0 && !(f.opcode inside {REQ_WRITE_UNIQUE, REQ_STASH_WRITE})) return;

    e          = new();
    e.op       = f.opcode;
    e.cluster  = c;
    e.la       = f.addr;
    e.in_priority = !f.allow_retry || f.opcode inside {REQ_WRITE_BACK, REQ_EVICT};
    e.decided  = !f.allow_retry;
    e.t_arrive = tb_cycle;
    if (f.opcode == REQ_STASH_WRITE && f.stash_tgt < CLUSTERS) e.stash_tgt = int'(f.stash_tgt);
    void'(line_of(f.addr));
    lines[f.addr].q.push_back(e);
    lines[f.addr].note($sformatf("%s from node %0d txn %0d retry %0b", f.opcode.name(), f.src_id, f.txn_id, f.allow_retry));
    open[key(s, f.src_id, f.txn_id)] = e;
  endfunction

  function void on_rsp(int unsigned s, rsp_flit_t f);
    int unsigned   k = key(s, f.tgt_id, f.txn_id);
    blr_home_entry e;
    if (f.opcode == RSP_PCRD_GRANT || !open.exists(k)) return;
    e = open[k];
    e.decided = 1'b1;
    if (f.opcode != RSP_RETRY_ACK && e.t_answer < 0) e.t_answer = tb_cycle;
    lines[e.la].note($sformatf("%s to node %0d txn %0d dbid %0d for %s", f.opcode.name(), f.tgt_id, f.txn_id, f.dbid, e.op.name()));
    case (f.opcode)
      RSP_RETRY_ACK: begin
        e.retried = 1'b1;
        open.delete(k);
      end
      RSP_DBID: e.dbid = int'(f.dbid);
      RSP_COMP, RSP_COMP_DBID: begin
        if (f.opcode == RSP_COMP && f.resp_err == RESP_NDERR) e.retried = 1'b1;
        e.done   = 1'b1;
        e.dbid   = int'(f.dbid);
        e.t_done = tb_cycle;
        if (e.op inside {REQ_CLEAN_UNIQUE, REQ_WRITE_BACK}) e.t_sync = tb_cycle;
        open.delete(k);
      end
      default: ;
    endcase
    process(e.la);
  endfunction

  function void on_dato(int unsigned s, dato_flit_t f);
    int unsigned   k = key(s, f.tgt_id, int'(f.dbid));
    blr_home_entry e;
    line_addr_t    la;

    // Stash data
    if (f.txn_id == TXN_W'(f.dbid) && stash_line.exists(k)) begin
      bit found = 1'b0;
      la = stash_line[k];
      stash_line.delete(k);
      if (lines.exists(la))
        foreach (lines[la].q[i]) begin
          e = lines[la].q[i];
          if (!found && e.op == REQ_STASH_WRITE && e.dbid == int'(f.dbid) && !e.pulled) begin
            e.pulled = 1'b1;
            e.t_sync = tb_cycle;
            found    = 1'b1;
          end
        end
      if (lines.exists(la)) lines[la].note($sformatf("stash CompData to node %0d home ID %0d", f.tgt_id, f.dbid));
      if (!found)
        tb_error($sformatf("home model: stash CompData from slice %0d home ID %0d for 0x%011h matches no StashWrite%s",
                           s, f.dbid, la, lines.exists(la) ? lines[la].history() : ""));
      process(la);
      return;
    end

    k = key(s, f.tgt_id, f.txn_id);
    if (!open.exists(k)) return;
    e = open[k];
    lines[e.la].note($sformatf("CompData %s to node %0d txn %0d dbid %0d for %s", f.grant.name(), f.tgt_id, f.txn_id, f.dbid, e.op.name()));
    e.decided  = 1'b1;
    if (e.t_answer < 0) e.t_answer = tb_cycle;
    e.done     = 1'b1;
    e.got_data = 1'b1;
    e.grant    = f.grant;
    e.dbid     = int'(f.dbid);
    e.t_done   = tb_cycle;
    e.t_sync   = tb_cycle;
    open.delete(k);
    process(e.la);
  endfunction

  // A declined SnpStash gets no stash CompData, and its home ID can next
  // serve a request of the target whose TxnID equals that ID. Its CompData
  // then also has txn_id equal to dbid, so the SnpStash is forgotten here
  // to keep that CompData from being taken for stash data.
  function void on_rspi(int unsigned s, rspi_flit_t f);
    int unsigned k = key(s, f.src_id, int'(f.txn_id));
    if (f.opcode != RSPI_SNP_RESP || f.pull || !stash_line.exists(k)) return;
    if (lines.exists(stash_line[k]))
      lines[stash_line[k]].note($sformatf("SnpStash declined by node %0d home ID %0d", f.src_id, f.txn_id));
    stash_line.delete(k);
  endfunction

  function void on_snp(int unsigned s, snp_flit_t f);
    blr_home_snoop x;
    if (f.tgt_id >= CLUSTERS) return;
    void'(line_of(f.addr));
    lines[f.addr].note($sformatf("%s to cluster %0d home ID %0d", f.opcode.name(), f.tgt_id, f.txn_id));
    x         = new();
    x.op      = f.opcode;
    x.cluster = int'(f.tgt_id);
    x.home_id = int'(f.txn_id);
    x.t       = tb_cycle;
    if (f.opcode == SNP_STASH) begin
      stash_line[key(s, f.tgt_id, int'(f.txn_id))] = f.addr;
      lines[f.addr].stash_sent.push_back(x);
      return;
    end
    lines[f.addr].snp.push_back(x);
  endfunction

  // ===========================================================================
  // Line order
  // ===========================================================================
  // A StashWrite's outcome is complete after its pull, or once a later
  // request has been answered, because the home sends nothing for a later
  // request until the StashWrite has retired.
  function bit resolvable(blr_home_line l);
    blr_home_entry e = l.q[0];
    if (!e.done) return 0;
    if (e.op != REQ_STASH_WRITE || e.pulled) return 1;
    for (int i = 1; i < l.q.size(); i++)
      if (l.q[i].decided && !l.q[i].retried && l.q[i].done) return 1;
    return 0;
  endfunction

  // Events that the home sends only while a request is at the front of the
  // line and that need an answer before it retires. A back-invalidation
  // snoop seen before the first of them at or after the head is ahead of
  // the head. A WriteBack's own CompDBIDResp does not bound it, because a
  // BI can be placed ahead of a WriteBack still waiting for its data.
  function longint bound(blr_home_line l);
    longint lim = NEVER;
    foreach (l.q[i]) begin
      blr_home_entry e = l.q[i];
      if (!e.decided || e.retried || e.t_sync < 0) continue;
      if (i == 0 && e.op == REQ_WRITE_BACK) continue;
      if (e.t_sync < lim) lim = e.t_sync;
    end
    return lim;
  endfunction

  // First request of the other lane that arrived while the head was still
  // queued, -1 if none. Either may have been accepted first.
  function int rival(blr_home_line l);
    blr_home_entry h = l.q[0];
    for (int i = 1; i < l.q.size(); i++) begin
      blr_home_entry e = l.q[i];
      if (e.in_priority == h.in_priority || e.retried) continue;
      if (h.t_answer >= 0 && e.t_arrive >= h.t_answer) return -1;
      return i;
    end
    return -1;
  endfunction

  // Findings of resolving two requests in one order, on a copy of the line
  function int unsigned try_order(blr_home_line l, int first, int second);
    blr_home_line  c = l.copy();
    blr_home_entry a = l.q[first];
    blr_home_entry b = l.q[second];
    trial       = 1'b1;
    trial_flags = 0;
    c.q.delete(first > second ? first : second);
    c.q.delete(first > second ? second : first);
    c.q.push_front(b);
    c.q.push_front(a);
    resolve(c, a);
    void'(c.q.pop_front());
    resolve(c, b);
    trial = 1'b0;
    return trial_flags;
  endfunction

  // Order of the head and its rival. An answer that needs a reply before
  // the transaction retires (t_sync) leaves while its request is active, and
  // every answer of a later request leaves after that reply. A request
  // answered no later than the other's t_sync therefore went first, however
  // long its own answer was held at the port. Otherwise the ports do not
  // show the order, and the order that explains the answers is taken,
  // trying first the order in which the two answers left.
  function bit rival_first(blr_home_line l, int r);
    blr_home_entry h = l.q[0];
    blr_home_entry e = l.q[r];
    bit            rival_sync = h.t_sync >= 0 && e.t_done <= h.t_sync;
    bit            head_sync  = e.t_sync >= 0 && h.t_done <= e.t_sync;
    bit            rival_pref = e.t_done < h.t_done;
    if (rival_sync || head_sync) return rival_sync;
    if (try_order(l, r * int'(rival_pref), r * int'(!rival_pref)) == 0) return rival_pref;
    return (try_order(l, r * int'(!rival_pref), r * int'(rival_pref)) == 0) ^ rival_pref;
  endfunction

  function void process(line_addr_t la);
    blr_home_line l;
    int           r;
    if (!lines.exists(la)) return;
    l = lines[la];
    while (l.q.size()) begin
      if (!l.q[0].decided) break;
      if (l.q[0].retried) begin
        void'(l.q.pop_front());
        continue;
      end

      // Head and a request of the other lane queued with it
      r = rival(l);
      if (r > 0) begin
        blr_home_entry e = l.q[r];
        if (!e.decided || !l.q[0].done || !e.done) break;
        lane_pairs++;
        if (rival_first(l, r)) begin
          lane_swaps++;
          l.note($sformatf("%s of cluster %0d taken as accepted ahead of %s of cluster %0d",
                           e.op.name(), e.cluster, l.q[0].op.name(), l.q[0].cluster));
          l.q.delete(r);
          l.q.push_front(e);
        end
      end

      if (!resolvable(l)) break;
      resolve(l, l.q[0]);
      void'(l.q.pop_front());
    end
  endfunction

  function void resolve(blr_home_line l, blr_home_entry e);
    logic [CLUSTERS-1:0] me = bit_of(e.cluster);
    bit                  grantor = e.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE};
    longint              lim = bound(l);
    blr_home_snoop       keep[$];
    bit                  stash_sent = 1'b0;

    // A BI behind a StashWrite snoops after its SnpStash, one ahead of it
    // before
    if (e.op == REQ_STASH_WRITE) begin
      foreach (l.stash_sent[i]) begin
        if (l.stash_sent[i].home_id != e.dbid) keep.push_back(l.stash_sent[i]);
        else if (!stash_sent) begin
          stash_sent = 1'b1;
          if (l.stash_sent[i].t < lim) lim = l.stash_sent[i].t;
        end
      end
      l.stash_sent = keep;
      keep.delete();
    end

    // Back-invalidations ahead of this request
    foreach (l.snp[i]) begin
      blr_home_snoop x = l.snp[i];
      if (x.t < lim && (x.home_id >= TRACKERS || (grantor && x.home_id != e.dbid))) bi_snoop(l, e.la, x);
      else keep.push_back(x);
    end
    l.snp = keep;
    keep.delete();

    // Snoops of this request, against the grants it found. Every request
    // completes only after all of its snoop responses (Slice Interface
    // Specification, section 5.3), so a later snoop with the same home ID
    // belongs to the next transaction that took the tracker.
    foreach (l.snp[i]) begin
      blr_home_snoop x = l.snp[i];
      if (x.home_id == e.dbid && x.t >= e.t_arrive && !(e.op inside {REQ_WRITE_BACK, REQ_EVICT})
          && x.t <= e.t_done) own_snoop(l, e, x);
      else keep.push_back(x);
    end
    l.snp = keep;

    case (e.op)
      REQ_READ_SHARED: begin
        line_state_e want = ((l.held & ~me) != '0) ? ST_S : ST_E;
        if (!trial) grants_checked++;
        if (!trial && want == ST_S) grants_shared++;
        if (e.got_data && e.grant != want && trial) trial_flags++;
        else if (e.got_data && e.grant != want) begin
          grant_flags++;
          tb_error($sformatf("home model: ReadShared of 0x%011h by cluster %0d granted %s, expected %s (granted %016b)%s",
                             e.la, e.cluster, e.grant.name(), want.name(), l.held, l.history()));
        end
        l.held  |= me;
        l.grace  = '0;
      end
      REQ_READ_UNIQUE: begin
        if (!trial) grants_checked++;
        l.held  = me;
        l.grace = '0;
      end
      REQ_CLEAN_UNIQUE: begin
        bit present = (l.held & me) != '0;
        if (!trial) clean_unique_checked++;
        if (present == e.got_data && trial) trial_flags++;
        else if (present == e.got_data) begin
          grant_flags++;
          tb_error($sformatf("home model: CleanUnique of 0x%011h by cluster %0d answered with %s, expected %s (granted %016b)%s",
                             e.la, e.cluster, e.got_data ? "CompData" : "Comp",
                             present ? "Comp" : "CompData", l.held, l.history()));
        end
        l.held  = me;
        l.grace = '0;
      end
      REQ_WRITE_BACK, REQ_EVICT: begin
        l.held  &= ~me;
        l.grace |= me;
      end
      REQ_WRITE_UNIQUE: l.held = '0;
      REQ_STASH_WRITE: begin
        l.held = '0;
        if (e.pulled) begin
          l.held  = bit_of(e.stash_tgt);
          l.grace = '0;
        end else if (stash_sent) l.grace |= bit_of(e.stash_tgt);
      end
      default: ;
    endcase
  endfunction

  // A back-invalidation may also reach a cluster whose WriteBack or Evict
  // the home has taken since the last grant, because the BI can be placed
  // ahead of a WriteBack or Evict whose pass is not done. It may also reach
  // a declined stash target, because the StashWrite's first pass makes the
  // target present until the second pass, and a BI created in between
  // carries it.
  function void bi_snoop(blr_home_line l, line_addr_t la, blr_home_snoop x);
    logic [CLUSTERS-1:0] b = bit_of(x.cluster);
    if (!trial) bi_snoops_checked++;
    if (((l.held | l.grace) & b) == '0 && trial) trial_flags++;
    else if (((l.held | l.grace) & b) == '0) begin
      snoop_flags++;
      tb_error($sformatf("home model: BI %s of 0x%011h home ID %0d to cluster %0d at %0d, which holds no grant of the line (granted %016b)%s",
                         x.op.name(), la, x.home_id, x.cluster, x.t, l.held, l.history()));
    end
    if (x.op == SNP_UNIQUE) begin
      l.held  &= ~b;
      l.grace &= ~b;
    end
  endfunction

  function void own_snoop(blr_home_line l, blr_home_entry e, blr_home_snoop x);
    logic [CLUSTERS-1:0] b = bit_of(x.cluster);
    if (!trial) snoops_checked++;
    if (((l.held & b) == '0 || x.cluster == e.cluster) && trial) trial_flags++;
    else if ((l.held & b) == '0 || (x.cluster == e.cluster)) begin
      snoop_flags++;
      tb_error($sformatf("home model: %s of 0x%011h by %s sent %s to cluster %0d at %0d, which %s (granted %016b)%s",
                         e.op.name(), e.la, e.cluster < 0 ? "the io agent" : $sformatf("cluster %0d", e.cluster),
                         x.op.name(), x.cluster, x.t,
                         x.cluster == e.cluster ? "is the requester" : "holds no grant of the line", l.held, l.history()));
    end
    if (x.op == SNP_UNIQUE) l.held &= ~b;
  endfunction

  // ===========================================================================
  // End of traffic: every request must have been placed in its line's order
  // ===========================================================================
  function void settle();
    int unsigned left = 0;
    foreach (lines[la]) begin
      blr_home_line l = lines[la];
      process(la);
      if (l.q.size() && l.q[0].decided && !l.q[0].retried && l.q[0].op == REQ_STASH_WRITE && l.q[0].done) begin
        resolve(l, l.q[0]);
        void'(l.q.pop_front());
        process(la);
      end
      foreach (l.q[i]) if (!l.q[i].retried) left++;
      if (l.q.size() == 0) begin
        foreach (l.snp[i]) bi_snoop(l, la, l.snp[i]);
        l.snp.delete();
      end
    end
    if (left != 0)
      tb_error($sformatf("home model: %0d requests were seen on REQ in but never answered", left));
    $display("MODEL grants %0d (S %0d), CleanUnique %0d, request snoops %0d, BI snoops %0d, grant flags %0d, snoop flags %0d",
             grants_checked, grants_shared, clean_unique_checked, snoops_checked, bi_snoops_checked,
             grant_flags, snoop_flags);
    $display("MODEL lane pairs %0d, taken out of arrival order %0d", lane_pairs, lane_swaps);
  endfunction

endclass
