// =============================================================================
// blr_quota_sb.svh : partition occupancy, quota and way checks
// =============================================================================

// =============================================================================
// Tag and SF row shadows, written by blr_tag_shadow
// =============================================================================
tag_row_t          shadow_tag[4][BANKS][ROWS];
sf_row_t           shadow_sf[4][BANKS][ROWS];
logic [LINE_CW-1:0] shadow_data[4][BANKS][WAY_GROUPS][ROWS*4];
int unsigned       shadow_regs[4][BANKS][2+WAY_GROUPS];
int unsigned       shadow_bad_regs;

// Kind 0 is the tag bank, 1 the SF bank, 2 + g data way group g
function automatic void shadow_register(int kind, int slice, int bank, string path);
  if ($test$plusargs("shadow_paths")) $display("shadow kind %0d bank %0d: %s", kind, bank, path);
  if (slice < 0 || slice > 3 || bank < 0 || bank >= BANKS || kind < 0 || kind >= 2 + WAY_GROUPS) begin
    shadow_bad_regs++;
    return;
  end
  shadow_regs[slice][bank][kind]++;
endfunction

function automatic void data_shadow_write(int slice, int bank, int group, int row, logic [LINE_CW-1:0] value);
  if (bank >= 0 && bank < BANKS && group < WAY_GROUPS && row < ROWS * 4)
    shadow_data[slice][bank][group][row] = value;
endfunction

function automatic void tag_shadow_write(int slice, int bank, int row, tag_row_t value);
  if (bank >= 0 && bank < BANKS && row < ROWS) shadow_tag[slice][bank][row] = value;
endfunction

function automatic void sf_shadow_write(int slice, int bank, int row, sf_row_t value);
  if (bank >= 0 && bank < BANKS && row < ROWS) shadow_sf[slice][bank][row] = value;
endfunction

// Exactly one tag and one SF wrapper per bank of every slice
function automatic bit shadow_complete();
  if (shadow_bad_regs != 0) return 0;
  for (int s = 0; s < 4; s++)
    for (int b = 0; b < BANKS; b++)
      for (int k = 0; k < 2 + WAY_GROUPS; k++) if (shadow_regs[s][b][k] != 1) return 0;
  return 1;
endfunction

// Data of way w: group w / 4, row 4 * (set >> 2) + w % 4, granule k in the
// low 64 bits of codeword [72k +: 72]
function automatic logic [LINE_W-1:0] llc_data_at(int unsigned s, set_t set, int unsigned way);
  logic [LINE_CW-1:0] row = shadow_data[s][set[BANK_W-1:0]][way / 4][4 * (set >> BANK_W) + way % 4];
  logic [LINE_W-1:0]  data;
  for (int k = 0; k < GRANULES; k++) data[64*k+:64] = row[GRAN_CW*k+:64];
  return data;
endfunction

// Way w of a row holds its codeword at [w*CW +: CW], data bits at the bottom
function automatic tag_entry_t tag_entry_at(int unsigned s, set_t set, int unsigned way);
  tag_cw_t cw = shadow_tag[s][set[BANK_W-1:0]][set >> BANK_W][way*TAG_CW+:TAG_CW];
  return tag_entry_t'(cw[TAG_ENTRY_W-1:0]);
endfunction

function automatic sf_entry_t sf_entry_at(int unsigned s, set_t set, int unsigned way);
  sf_cw_t cw = shadow_sf[s][set[BANK_W-1:0]][set >> BANK_W][way*SF_CW+:SF_CW];
  return sf_entry_t'(cw[SF_ENTRY_W-1:0]);
endfunction

// LLC way holding la in slice s, or -1
function automatic int llc_way_of(int unsigned s, line_addr_t la);
  for (int w = 0; w < WAYS; w++) begin
    tag_entry_t e = tag_entry_at(s, set_of(la), w);
    if (e.valid === 1'b1 && e.tag == tag_of(la)) return w;
  end
  return -1;
endfunction

// SF way holding la in slice s, or -1
function automatic int sf_way_of(int unsigned s, line_addr_t la);
  for (int w = 0; w < WAYS; w++) begin
    sf_entry_t e = sf_entry_at(s, set_of(la), w);
    if (e.valid === 1'b1 && e.tag == tag_of(la)) return w;
  end
  return -1;
endfunction

// =============================================================================
// Quota scoreboard
// =============================================================================
class blr_quota_sb;

  localparam int unsigned QUOTA_RESET = 32768;

  blr_env            env;
  blr_tb_cfg         cfg;

  int unsigned       quota[4][PARTS];
  int unsigned       quota_max[4][PARTS];
  int unsigned       last_count[4][PARTS];
  logic [WAYS-1:0]   mask_union[4][PARTS];
  bit                quota_lowered[4][PARTS];
  int unsigned       checks;
  longint            lines_seen;

  function new(blr_env env);
    this.env = env;
    this.cfg = env.cfg;
    on_reset();
  endfunction

  // Registers back at their reset values, arrays swept
  function void on_reset();
    for (int s = 0; s < 4; s++)
      for (int p = 0; p < PARTS; p++) begin
        quota[s][p]         = QUOTA_RESET;
        quota_max[s][p]     = QUOTA_RESET;
        last_count[s][p]    = 0;
        mask_union[s][p]    = '1;
        quota_lowered[s][p] = 0;
      end
  endfunction

  // ===========================================================================
  // Register writes that the checks must know about
  // ===========================================================================
  task set_mask(int unsigned s, int unsigned p, logic [WAYS-1:0] mask);
    env.apb[s].write(12'h080 + 12'(4 * p), 32'(mask));
    mask_union[s][p] |= mask;
  endtask

  task set_quota(int unsigned s, int unsigned p, int unsigned q);
    env.apb[s].write(12'h100 + 12'(4 * p), 32'(q));
    quota[s][p] = q;
    if (q > quota_max[s][p]) quota_max[s][p] = q;
    if (q < QUOTA_RESET) quota_lowered[s][p] = 1;
  endtask

  // ===========================================================================
  // Backdoor count of valid lines per partition
  // ===========================================================================
  function void count(int unsigned s, logic [WAYS-1:0] gated, output int unsigned occ[PARTS]);
    foreach (occ[p]) occ[p] = 0;
    for (int set = 0; set < SETS; set++)
      for (int w = 0; w < WAYS; w++) begin
        tag_entry_t e = tag_entry_at(s, set_t'(set), w);
        line_addr_t la;
        if (e.valid !== 1'b1) continue;
        la = addr_of(e.tag, set_t'(set));
        lines_seen++;
        occ[e.part]++;

        // A decode that does not name a touched line of this slice means the
        // row layout is not the one assumed above
        if (cfg.slice_of(la) != s || !env.sb.gold.exists(la))
          tb_error($sformatf("slice %0d set %0d way %0d: valid tag entry for 0x%011h, a line the test never touched",
                             s, set, w, la));
        if (gated[w])
          tb_error($sformatf("slice %0d set %0d: valid line 0x%011h in gated way %0d", s, set, la, w));
        if (!quota_lowered[s][e.part] && !mask_union[s][e.part][w])
          tb_error($sformatf("slice %0d set %0d: line 0x%011h of partition %0d in way %0d, outside every mask it had (%04h)",
                             s, set, la, e.part, w, mask_union[s][e.part]));
      end
  endfunction

  // ===========================================================================
  // Check at a quiescent point
  // ===========================================================================
  task check(string when);
    if (!shadow_complete()) begin
      tb_error($sformatf("quota check %s: the tag, SF and data wrappers of every bank were not found for the backdoor", when));
      return;
    end
    checks++;
    for (int s = 0; s < cfg.slices; s++) begin
      logic [31:0]     d;
      logic [31:0]     status;
      logic [WAYS-1:0] gated = '0;
      int unsigned     occ[PARTS];

      // Gated ways in WAYS_REDUCED
      env.apb[s].read(12'h008, status);
      if (pwr_state_e'(status[3:2]) == PWR_WAYS_REDUCED) begin
        env.apb[s].read(12'h014, d);
        for (int g = 0; g < WAY_GROUPS; g++) if (d[g]) gated[4*g+:4] = '1;
      end

      count(s, gated, occ);
      for (int p = 0; p < PARTS; p++) begin
        int unsigned ceiling = quota_max[s][p] > last_count[s][p] ? quota_max[s][p] : last_count[s][p];
        env.apb[s].read(12'h180 + 12'(4 * p), d);
        if (d != 32'(occ[p]))
          tb_error($sformatf("quota check %s: slice %0d PART_OCC[%0d] reads %0d, %0d valid lines in the tag arrays",
                             when, s, p, d, occ[p]));
        if (occ[p] > ceiling)
          tb_error($sformatf("quota check %s: slice %0d partition %0d holds %0d lines, above its quota %0d (before: %0d lines)",
                             when, s, p, occ[p], quota_max[s][p], last_count[s][p]));
        last_count[s][p] = occ[p];
        quota_max[s][p]  = quota[s][p];
      end
    end
  endtask

endclass
