// =============================================================================
// blr_tb_cfg.svh : testbench knobs, errors and shared helpers
// =============================================================================

// =============================================================================
// Error count and report
// =============================================================================
int unsigned tb_errors     = 0;
int unsigned tb_max_errors = 10;
longint      tb_cycle      = 0;

function automatic void tb_error(string msg);
  tb_errors++;
  $display("ERROR [%0d] %s", tb_cycle, msg);
  if (tb_errors >= tb_max_errors) begin
    $display("TEST FAILED: %0d errors", tb_errors);
    $finish;
  end
endfunction

function automatic int unsigned urand(int unsigned lo, int unsigned hi);
  if (hi <= lo) return lo;
  return lo + ($urandom % (hi - lo + 1));
endfunction

function automatic bit chance(int unsigned per_mille);
  return ($urandom % 1000) < per_mille;
endfunction

function automatic logic [LINE_W-1:0] rand_line();
  logic [LINE_W-1:0] line;
  for (int i = 0; i < LINE_W / 32; i++) line[32*i+:32] = $urandom;
  return line;
endfunction

// Byte-enable mask expanded to data bits
function automatic logic [LINE_W-1:0] be_bits(logic [LINE_BYTES-1:0] be);
  logic [LINE_W-1:0] mask;
  for (int i = 0; i < LINE_BYTES; i++) mask[8*i+:8] = {8{be[i]}};
  return mask;
endfunction

// Slice index of a bound probe, from g_slice[n] in its instance path, or -1
function automatic int slice_of_path(string path);
  int slice = -1;
  for (int i = 0; i + 9 < path.len(); i++)
    if (path.substr(i, i + 7) == "g_slice[") slice = path.getc(i + 8) - "0";
  return slice;
endfunction

// Memory contents before any write: a fixed function of the line address
function automatic logic [LINE_W-1:0] init_line(line_addr_t la);
  logic [LINE_W-1:0] line;
  logic [63:0]       x;
  for (int g = 0; g < GRANULES; g++) begin
    x = 64'(la) * 64'h9E37_79B9_7F4A_7C15 + 64'(g) * 64'hBF58_476D_1CE4_E5B9;
    x = x ^ (x >> 31);
    x = x * 64'h94D0_49BB_1331_11EB;
    line[64*g+:64] = x ^ (x >> 29);
  end
  return line;
endfunction

// =============================================================================
// Data-array enable counts, filled by blr_ram_probe
// =============================================================================
int unsigned       probe_count;
int unsigned       probe_slice[256];
longint unsigned   probe_reads[256];
longint unsigned   probe_writes[256];

function automatic int probe_register(int unsigned slice);
  probe_slice[probe_count] = slice;
  return probe_count++;
endfunction

function automatic longint unsigned data_reads(int unsigned slice);
  longint unsigned n = 0;
  for (int i = 0; i < probe_count; i++) if (probe_slice[i] == slice) n += probe_reads[i];
  return n;
endfunction

function automatic longint unsigned data_writes(int unsigned slice);
  longint unsigned n = 0;
  for (int i = 0; i < probe_count; i++) if (probe_slice[i] == slice) n += probe_writes[i];
  return n;
endfunction

// =============================================================================
// Configuration
// =============================================================================
class blr_tb_cfg;

  // Topology
  int unsigned slices      = 4;
  int unsigned slice_base  = 32;
  int unsigned io_node     = 40;
  int unsigned hash_mode   = 0;

  // Mesh
  int unsigned lat         = 6;
  int unsigned jitter      = 4;
  int unsigned bp_pm       = 100;
  int unsigned out_slots   = 8;

  // Memory
  int unsigned rd_lat      = 40;
  int unsigned wr_lat      = 30;
  int unsigned mem_jitter  = 20;
  int unsigned ready_pm    = 800;
  int unsigned rerr_pm     = 0;
  int unsigned poison_pm   = 0;
  int unsigned berr_pm     = 0;

  // Clusters
  int unsigned c_sets      = 4;
  int unsigned c_ways      = 2;
  bit          evict_notice = 0;
  int unsigned evict_pm    = 0;
  int unsigned c_max_out   = 8;
  int unsigned c_issue_pm  = 200;
  int unsigned store_pm    = 400;
  int unsigned io_issue_pm = 50;
  int unsigned partial_pm  = 500;
  int unsigned stash_pm    = 300;

  // Stimulus
  int unsigned lines       = 64;
  int unsigned set_lines   = 0;
  int unsigned ops         = 2000;
  int unsigned watchdog    = 20000;
  int unsigned seed        = 1;

  // End checks
  bit          allow_protocol_errors = 0;
  bit          stash_events = 0;
  bit          stash_both_answers = 0;
  string       test        = "smoke";

  function void read_plusargs();
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("hash=%d", hash_mode));
    void'($value$plusargs("lat=%d", lat));
    void'($value$plusargs("jitter=%d", jitter));
    void'($value$plusargs("bp=%d", bp_pm));
    void'($value$plusargs("rd_lat=%d", rd_lat));
    void'($value$plusargs("wr_lat=%d", wr_lat));
    void'($value$plusargs("ops=%d", ops));
    void'($value$plusargs("lines=%d", lines));
    void'($value$plusargs("evict_notice=%d", evict_notice));
    void'($value$plusargs("evict_pm=%d", evict_pm));
    void'($value$plusargs("set_lines=%d", set_lines));
    void'($value$plusargs("c_max_out=%d", c_max_out));
    void'($value$plusargs("rerr=%d", rerr_pm));
    void'($value$plusargs("berr=%d", berr_pm));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("max_errors=%d", tb_max_errors));
    void'($value$plusargs("stash_events=%d", stash_events));
  endfunction

  function int unsigned slice_of(line_addr_t la);
    logic [1:0] h;
    if (hash_mode == 1) return la[1:0];
    h = '0;
    for (int i = 0; i < 20; i += 2) h ^= la[i+:2];
    return h;
  endfunction

  function bit is_slice(int unsigned node);
    return node >= slice_base && node < slice_base + slices;
  endfunction

endclass
