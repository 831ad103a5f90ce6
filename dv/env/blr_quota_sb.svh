// =============================================================================
// blr_quota_sb.svh : partition occupancy, quota and way checks
// =============================================================================

// =============================================================================
// SECDED decode of the testbench
// =============================================================================
// Data column i of a CHECK_W-bit code is the i-th value of weight 3 in
// increasing order, then of weight 5, and so on (Bolster-LLC Common Block
// Library, section 7.1). Written from that text, not from the RTL decoder.
typedef enum int {
  ECC_CLEAN,
  ECC_CORRECTED,
  ECC_POISON,
  ECC_UNCORRECTABLE
} ecc_status_e;

logic [7:0] ecc_columns[int unsigned][$];

function automatic void ecc_column_table(int unsigned check_w);
  if (ecc_columns.exists(check_w)) return;
  ecc_columns[check_w] = {};
  for (int weight = 3; weight <= int'(check_w); weight += 2)
    for (int unsigned v = 0; v < (1 << check_w); v++)
      if ($countones(v) == weight) ecc_columns[check_w].push_back(8'(v));
endfunction

// Corrects data in place. A granule read as syndrome 8'h7f is poisoned.
function automatic ecc_status_e ecc_decode(inout logic [63:0] data, input logic [7:0] check,
                                           input int unsigned data_w, input int unsigned check_w,
                                           input bit granule = 0);
  logic [7:0] syndrome = check;
  ecc_column_table(check_w);
  for (int i = 0; i < int'(data_w); i++) if (data[i]) syndrome ^= ecc_columns[check_w][i];
  syndrome &= 8'((1 << check_w) - 1);
  if (syndrome == '0) return ECC_CLEAN;
  if (granule && syndrome == 8'h7f) return ECC_POISON;
  if ($countones(syndrome) == 1) return ECC_CORRECTED;
  for (int i = 0; i < int'(data_w); i++)
    if (ecc_columns[check_w][i] == syndrome) begin
      data[i] = ~data[i];
      return ECC_CORRECTED;
    end
  return ECC_UNCORRECTABLE;
endfunction

// =============================================================================
// Tag, SF and data rows read through the RAM models' backdoor
// =============================================================================
// The rows are copied by arrays_read and decoded by the accessors below, so a
// bit flipped into a RAM model is seen and corrected as the slice would.
tag_row_t           array_tag[4][BANKS][ROWS];
sf_row_t            array_sf[4][BANKS][ROWS];
logic [LINE_CW-1:0] array_data[4][BANKS][WAY_GROUPS][ROWS*4];
longint             array_reads;
longint             array_corrected;
longint             array_uncorrectable;

// Every tag, SF and data RAM of every slice known to the power probe
function automatic bit arrays_found(int unsigned slices);
  for (int s = 0; s < int'(slices); s++)
    for (int b = 0; b < BANKS; b++) begin
      if (ram_find(s, RAM_TAG, b) < 0 || ram_find(s, RAM_SF, b) < 0) return 0;
      for (int g = 0; g < WAY_GROUPS; g++) if (ram_find(s, RAM_DATA, b, g) < 0) return 0;
    end
  return 1;
endfunction

// Copy the rows of one set (set >= 0) or of every set of a slice. The probe
// serves every queued read at its next clock edge.
task automatic arrays_read(blr_env env, int unsigned slice, int set = -1);
  int unsigned ids[$];
  int unsigned rows[$];
  longint      t0 = tb_cycle;
  for (int b = 0; b < BANKS; b++) begin
    int tag_id = ram_find(slice, RAM_TAG, b);
    int sf_id  = ram_find(slice, RAM_SF, b);
    if (set >= 0 && set % BANKS != b) continue;
    if (tag_id < 0 || sf_id < 0) begin
      tb_error($sformatf("slice %0d bank %0d: tag or SF RAM not found for the backdoor", slice, b));
      return;
    end
    for (int r = 0; r < ROWS; r++) begin
      if (set >= 0 && r != set / BANKS) continue;
      ids.push_back(tag_id);
      rows.push_back(r);
      ids.push_back(sf_id);
      rows.push_back(r);
    end
    for (int g = 0; g < WAY_GROUPS; g++) begin
      int data_id = ram_find(slice, RAM_DATA, b, g);
      if (data_id < 0) begin
        tb_error($sformatf("slice %0d bank %0d group %0d: data RAM not found for the backdoor", slice, b, g));
        return;
      end
      for (int r = 0; r < ROWS * 4; r++) begin
        if (set >= 0 && r / 4 != set / BANKS) continue;
        ids.push_back(data_id);
        rows.push_back(r);
      end
    end
  end
  foreach (ids[i]) begin
    ram_read_cycle[ids[i]].delete(rows[i]);
    ram_read(ids[i], rows[i]);
  end

  // Served rows are copied back
  foreach (ids[i]) begin
    while (!ram_read_cycle[ids[i]].exists(rows[i])) begin
      env.cycles(1);
      if (tb_cycle - t0 > 20) begin
        tb_error($sformatf("backdoor read of %s row %0d not served", ram_path[ids[i]], rows[i]));
        return;
      end
    end
  end
  foreach (ids[i]) begin
    int unsigned id = ids[i];
    int          index[$];
    int          n;
    ram_path_indices(id, index);
    n = index.size();
    case (ram_kind[id])
      RAM_TAG:  array_tag[slice][index[n-1]][rows[i]] = TAG_ROW_W'(ram_read_value[id][rows[i]]);
      RAM_SF:   array_sf[slice][index[n-1]][rows[i]] = SF_ROW_W'(ram_read_value[id][rows[i]]);
      RAM_DATA: array_data[slice][index[n-2]][index[n-1]][rows[i]] = LINE_CW'(ram_read_value[id][rows[i]]);
      default: ;
    endcase
    array_reads++;
  end
endtask

// Granule k sits in the low 64 bits of codeword [72k +: 72]. Way w is group
// w / 4, row 4 * (set >> 2) + w % 4.
function automatic logic [LINE_W-1:0] llc_data_at(int unsigned s, set_t set, int unsigned way,
                                                  output logic [GRANULES-1:0] poison);
  logic [LINE_CW-1:0] row = array_data[s][set[BANK_W-1:0]][way / 4][4 * (set >> BANK_W) + way % 4];
  logic [LINE_W-1:0]  data;
  poison = '0;
  for (int k = 0; k < GRANULES; k++) begin
    logic [63:0] d = row[GRAN_CW*k+:64];
    ecc_status_e st = ecc_decode(d, row[GRAN_CW*k+64+:8], 64, 8, 1);
    if (st == ECC_CORRECTED) array_corrected++;
    if (st == ECC_UNCORRECTABLE) array_uncorrectable++;
    poison[k] = st inside {ECC_POISON, ECC_UNCORRECTABLE};
    data[64*k+:64] = d;
  end
  return data;
endfunction

// Way w of a row holds its codeword at [w*CW +: CW], check bits above the
// entry. An entry that does not decode is taken as invalid, as the slice
// takes it.
function automatic tag_entry_t tag_entry_at(int unsigned s, set_t set, int unsigned way);
  tag_cw_t     cw = array_tag[s][set[BANK_W-1:0]][set >> BANK_W][way*TAG_CW+:TAG_CW];
  logic [63:0] d = 64'(cw[TAG_ENTRY_W-1:0]);
  ecc_status_e st = ecc_decode(d, 8'(cw[TAG_CW-1:TAG_ENTRY_W]), TAG_ENTRY_W, TAG_ECC_W);
  tag_entry_t  e = tag_entry_t'(d[TAG_ENTRY_W-1:0]);
  if (st == ECC_CORRECTED) array_corrected++;
  if (st == ECC_UNCORRECTABLE) begin
    array_uncorrectable++;
    e.valid = 1'b0;
  end
  return e;
endfunction

function automatic sf_entry_t sf_entry_at(int unsigned s, set_t set, int unsigned way);
  sf_cw_t      cw = array_sf[s][set[BANK_W-1:0]][set >> BANK_W][way*SF_CW+:SF_CW];
  logic [63:0] d = 64'(cw[SF_ENTRY_W-1:0]);
  ecc_status_e st = ecc_decode(d, 8'(cw[SF_CW-1:SF_ENTRY_W]), SF_ENTRY_W, SF_ECC_W);
  sf_entry_t   e = sf_entry_t'(d[SF_ENTRY_W-1:0]);
  if (st == ECC_CORRECTED) array_corrected++;
  if (st == ECC_UNCORRECTABLE) begin
    array_uncorrectable++;
    e.valid = 1'b0;
  end
  return e;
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
    env.apb[s].write(PART_MASK_OFFSET + 12'(PART_MASK_STRIDE * p), 32'(mask));
    mask_union[s][p] |= mask;
  endtask

  task set_quota(int unsigned s, int unsigned p, int unsigned q);
    env.apb[s].write(PART_QUOTA_OFFSET + 12'(PART_QUOTA_STRIDE * p), 32'(q));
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
    if (!arrays_found(cfg.slices)) begin
      tb_error($sformatf("quota check %s: the tag, SF and data RAMs of every bank were not found for the backdoor", when));
      return;
    end
    for (int s = 0; s < cfg.slices; s++) arrays_read(env, s);
    checks++;
    for (int s = 0; s < cfg.slices; s++) begin
      logic [31:0]     d;
      logic [31:0]     status;
      logic [WAYS-1:0] gated = '0;
      int unsigned     occ[PARTS];

      // Gated ways in WAYS_REDUCED
      env.apb[s].read(STATUS_OFFSET, status);
      if (pwr_state_e'(status[3:2]) == PWR_WAYS_REDUCED) begin
        env.apb[s].read(PWR_CFG_OFFSET, d);
        for (int g = 0; g < WAY_GROUPS; g++) if (d[g]) gated[4*g+:4] = '1;
      end

      count(s, gated, occ);
      for (int p = 0; p < PARTS; p++) begin
        int unsigned ceiling = quota_max[s][p] > last_count[s][p] ? quota_max[s][p] : last_count[s][p];
        env.apb[s].read(PART_OCC_OFFSET + 12'(PART_OCC_STRIDE * p), d);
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
