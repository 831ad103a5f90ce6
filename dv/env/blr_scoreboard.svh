// =============================================================================
// blr_scoreboard.svh : home reference model with golden memory
// =============================================================================

// A WriteUnique or StashWrite in the line's order, not yet seen complete
class blr_wr_rec;
  line_addr_t            la;
  logic [LINE_W-1:0]     data;
  logic [LINE_BYTES-1:0] be;
  logic [GRANULES-1:0]   poison;
  bit                    committed;
  int                    stash_cluster = -1;
endclass

`include "blr_home_model.svh"

// What a cluster holds, as the scoreboard sees it
virtual class blr_cache_view;
  pure virtual function line_state_e state_of(line_addr_t la);
  pure virtual function logic [LINE_W-1:0] data_of(line_addr_t la);
  pure virtual function logic [GRANULES-1:0] poison_of(line_addr_t la);
endclass

class blr_scoreboard;

  typedef struct {
    logic [LINE_W-1:0]   data;
    logic [GRANULES-1:0] maybe_poison;
    bit                  unknown;
  } gold_t;

  localparam int unsigned MAX_ALTS     = 8;
  localparam longint      SKIPPED_BOUND = 0;

  blr_tb_cfg           cfg;
  blr_home_model       home;
  blr_cache_view       views[CLUSTERS];
  gold_t               gold[line_addr_t];
  gold_t               alts[line_addr_t][$];
  blr_wr_rec           pend[line_addr_t][$];

  // Statistics
  longint              reads_checked;
  longint              writes_committed;
  longint              stores;
  longint              skipped_unknown;
  longint              stores_before_write;
  longint              wbb_forwards;
  longint              lost_writes;
  longint              alt_reads;

  // AXI traffic per line, for the write-back-buffer forwarding count
  longint              axi_read_at[line_addr_t];
  longint              axi_write_done_at[line_addr_t];
  logic [LINE_W-1:0]   axi_write_open[line_addr_t];
  logic [GRANULES-1:0] axi_write_open_poison[line_addr_t];
  logic [LINE_W-1:0]   axi_write_last[line_addr_t];

  // Memory contents and poison as the successful writes left them
  logic [LINE_W-1:0]   mem_line[line_addr_t];
  logic [GRANULES-1:0] mem_poison[line_addr_t];
  bit                  write_lost[line_addr_t];

  function new(blr_tb_cfg cfg);
    this.cfg = cfg;
    home     = new(cfg);
  endfunction

  // ===========================================================================
  // Golden line
  // ===========================================================================
  function gold_t get(line_addr_t la);
    if (!gold.exists(la)) gold[la] = '{data: init_line(la), maybe_poison: '0, unknown: 1'b0};
    return gold[la];
  endfunction

  function gold_t apply(gold_t base, blr_wr_rec w);
    gold_t          r = base;
    logic [LINE_W-1:0] m = be_bits(w.be);
    r.data = (base.data & ~m) | (w.data & m);
    for (int g = 0; g < GRANULES; g++) begin
      if (&w.be[8*g+:8]) r.maybe_poison[g] = w.poison[g];
      else if (w.poison[g]) r.maybe_poison[g] = 1'b1;
    end
    return r;
  endfunction

  // Granules outside the returned poison must match, and poison must be possible
  function bit same(gold_t g, logic [LINE_W-1:0] data, logic [GRANULES-1:0] poison);
    if ((poison & ~g.maybe_poison) != '0) return 0;
    for (int i = 0; i < GRANULES; i++)
      if (!poison[i] && data[64*i+:64] !== g.data[64*i+:64]) return 0;
    return 1;
  endfunction

  // ===========================================================================
  // Read check: the last write in the line's order, or a later pending one
  // ===========================================================================
  function void check_read(line_addr_t la, logic [LINE_W-1:0] data, logic [GRANULES-1:0] poison,
                           string who);
    gold_t bases[$];
    gold_t cand;
    int    n;
    bases.push_back(get(la));
    if (bases[0].unknown) begin
      skipped_unknown++;
      return;
    end
    reads_checked++;
    if (alts.exists(la)) foreach (alts[la][a]) bases.push_back(alts[la][a]);
    n = pend.exists(la) ? pend[la].size() : 0;
    foreach (bases[b]) begin
      cand = bases[b];
      for (int k = 0; k <= n; k++) begin
        if (k > 0) cand = apply(cand, pend[la][k-1]);
        if (same(cand, data, poison)) begin
          if (k > 0) commit_upto(la, k);
          if (b > 0) alt_reads++;
          return;
        end
      end
    end
    report_mismatch(la, data, poison, who, n);
  endfunction

  function void report_mismatch(line_addr_t la, logic [LINE_W-1:0] data,
                                logic [GRANULES-1:0] poison, string who, int n);
    gold_t g = get(la);
    string s;
    s = $sformatf("%s: line 0x%011h data differs from golden (pending writes %0d, poison %02h, maybe %02h)",
                  who, la, n, poison, g.maybe_poison);
    for (int i = 0; i < GRANULES; i++)
      if (data[64*i+:64] !== g.data[64*i+:64])
        s = {s, $sformatf("\n    granule %0d seen %016h golden %016h", i, data[64*i+:64], g.data[64*i+:64])};
    tb_error(s);
  endfunction

  // ===========================================================================
  // Writes
  // ===========================================================================
  function void add_pending(blr_wr_rec w);
    void'(get(w.la));
    pend[w.la].push_back(w);
  endfunction

  function void commit_upto(line_addr_t la, int k);
    for (int i = 0; i < k; i++) begin
      blr_wr_rec w = pend[la].pop_front();
      gold[la] = apply(gold[la], w);
      if (alts.exists(la)) foreach (alts[la][a]) alts[la][a] = apply(alts[la][a], w);
      w.committed = 1;
      writes_committed++;
    end
    merge_alts(la);
  endfunction

  // Comp received: the write and every write ahead of it are in the line
  function void complete_write(blr_wr_rec w);
    int idx = -1;
    if (w.committed) begin
      check_holders(w.la, "after WriteUnique Comp");
      return;
    end
    foreach (pend[w.la][i]) if (pend[w.la][i] == w) idx = i;
    if (idx < 0) begin
      tb_error($sformatf("write record for line 0x%011h lost", w.la));
      return;
    end
    commit_upto(w.la, idx + 1);
    check_holders(w.la, "after WriteUnique Comp");
  endfunction

  // Store by the single writer. A pending write has not snooped this holder
  // yet, so it is still unordered and the store goes ahead of it.
  function void store(line_addr_t la, int unsigned gran, logic [63:0] value, int unsigned cluster);
    void'(get(la));
    if (pend.exists(la) && pend[la].size() != 0) stores_before_write++;
    gold[la].data[64*gran+:64] = value;
    gold[la].maybe_poison[gran] = 1'b0;
    if (alts.exists(la))
      foreach (alts[la][a]) begin
        alts[la][a].data[64*gran+:64] = value;
        alts[la][a].maybe_poison[gran] = 1'b0;
      end
    merge_alts(la);
    stores++;
  endfunction

  // A write that memory answered with an error is lost, and a later miss
  // returns what memory held before it, with the poison that memory stored
  // for it (Slice Interface Specification, section 7, rule 6). The line may
  // still be held with the lost data, so both values stay candidates, each
  // with the writes after it.
  function void mark_unknown(line_addr_t la);
    gold_t old;
    void'(get(la));
    write_lost[la] = 1'b1;
    lost_writes++;
    old.data         = mem_line.exists(la) ? mem_line[la] : init_line(la);
    old.maybe_poison = mem_poison.exists(la) ? mem_poison[la] : '0;
    old.unknown      = 1'b0;
    alts[la].push_back(old);
    merge_alts(la);
    if (alts[la].size() > MAX_ALTS) gold[la].unknown = 1'b1;
  endfunction

  function void merge_alts(line_addr_t la);
    gold_t keep[$];
    if (!alts.exists(la)) return;
    foreach (alts[la][a]) begin
      bit dup = alts[la][a].data === gold[la].data;
      foreach (keep[k]) if (keep[k].data === alts[la][a].data) dup = 1'b1;
      if (dup) begin
        gold[la].maybe_poison |= alts[la][a].maybe_poison;
        foreach (keep[k]) if (keep[k].data === alts[la][a].data) keep[k].maybe_poison |= alts[la][a].maybe_poison;
      end else keep.push_back(alts[la][a]);
    end
    if (keep.size() == 0) alts.delete(la);
    else alts[la] = keep;
  endfunction

  function void note_mem_poison(line_addr_t la, logic [GRANULES-1:0] mask);
    void'(get(la));
    gold[la].maybe_poison |= mask;
    if (alts.exists(la)) foreach (alts[la][a]) alts[la][a].maybe_poison |= mask;
  endfunction

  // ===========================================================================
  // Single writer and holder data
  // ===========================================================================
  function void check_swmr(line_addr_t la, string when);
    int unique_n = 0;
    int shared_n = 0;
    for (int c = 0; c < CLUSTERS; c++) begin
      line_state_e st = views[c].state_of(la);
      if (st == ST_E || st == ST_M) unique_n++;
      else if (st == ST_S) shared_n++;
    end
    if (unique_n > 1 || (unique_n == 1 && shared_n > 0))
      tb_error($sformatf("single writer broken on 0x%011h %s: %0d unique, %0d shared holders",
                         la, when, unique_n, shared_n));
  endfunction

  // A holder may keep either value of a line whose memory write was lost.
  function void check_holders(line_addr_t la, string when);
    gold_t g = get(la);
    bit    held_ok;
    if (g.unknown) return;
    for (int c = 0; c < CLUSTERS; c++) begin
      if (views[c].state_of(la) == ST_I) continue;
      held_ok = same(g, views[c].data_of(la), views[c].poison_of(la));
      if (!held_ok && alts.exists(la))
        foreach (alts[la][a])
          if (same(alts[la][a], views[c].data_of(la), views[c].poison_of(la))) held_ok = 1'b1;
      if (!held_ok)
        tb_error($sformatf("cluster %0d holds stale data for 0x%011h %s", c, la, when));
    end
  endfunction

  // ===========================================================================
  // Write-back-buffer forwarding seen at the ports
  // ===========================================================================
  function void note_axi_read(line_addr_t la);
    axi_read_at[la] = tb_cycle;
  endfunction

  function void note_axi_write(line_addr_t la, logic [LINE_W-1:0] data,
                              logic [GRANULES-1:0] poison);
    axi_write_open[la]        = data;
    axi_write_open_poison[la] = poison;
  endfunction

  function void note_axi_write_done(line_addr_t la);
    if (!axi_write_open.exists(la)) return;
    if (write_lost.exists(la)) write_lost.delete(la);
    else begin
      mem_line[la]   = axi_write_open[la];
      mem_poison[la] = axi_write_open_poison[la];
    end
    axi_write_last[la]    = axi_write_open[la];
    axi_write_done_at[la] = tb_cycle;
    axi_write_open.delete(la);
    axi_write_open_poison.delete(la);
  endfunction

  // A read counts as forwarded when its data equals a write of the line that
  // memory had not completed while the read was outstanding, and no AXI read
  // of the line was issued meanwhile
  function void note_read_served(line_addr_t la, longint issued, logic [LINE_W-1:0] data);
    if (axi_read_at.exists(la) && axi_read_at[la] >= issued) return;
    if (axi_write_open.exists(la) && axi_write_open[la] === data) wbb_forwards++;
    else if (axi_write_done_at.exists(la) && axi_write_done_at[la] >= issued
             && axi_write_last[la] === data) wbb_forwards++;
  endfunction

  // ===========================================================================
  // Reset of the whole domain: memory holds the truth from here on
  // ===========================================================================
  function void resync(line_addr_t la, logic [LINE_W-1:0] data, logic [GRANULES-1:0] poison);
    gold[la]       = '{data: data, maybe_poison: poison, unknown: 1'b0};
    mem_line[la]   = data;
    mem_poison[la] = poison;
    alts.delete(la);
  endfunction

  function void clear_pending();
    pend.delete();
    axi_write_open.delete();
    axi_write_open_poison.delete();
    write_lost.delete();
    home.reset();
  endfunction

  // ===========================================================================
  // Quiescent point: the home model settles and skipped reads are bounded
  // ===========================================================================
  function void finish();
    home.settle();
    $display("MODEL reads checked %0d, skipped %0d (bound %0d), lost memory writes %0d, reads matching the older value %0d",
             reads_checked, skipped_unknown, SKIPPED_BOUND, lost_writes, alt_reads);
    if (skipped_unknown > SKIPPED_BOUND)
      tb_error($sformatf("%0d reads skipped for an unknown golden value, bound %0d", skipped_unknown, SKIPPED_BOUND));
  endfunction

endclass
