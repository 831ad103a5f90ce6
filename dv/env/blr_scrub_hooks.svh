// =============================================================================
// blr_scrub_hooks.svh : RAM backdoor reads and the data-array access logs
// =============================================================================

// =============================================================================
// Backdoor reads, served by blr_ram_power_probe at its next rising edge
// =============================================================================
localparam int unsigned RAM_ROW_MAX = 1024;

typedef logic [RAM_ROW_MAX-1:0] ram_row_t;

int unsigned ram_reads[RAM_MAX][$];
ram_row_t    ram_read_value[RAM_MAX][int unsigned];
longint      ram_read_cycle[RAM_MAX][int unsigned];

function automatic void ram_read(int unsigned id, int unsigned row);
  ram_reads[id].push_back(row);
endfunction

function automatic bit ram_read_next(int unsigned id, output int unsigned row);
  if (ram_reads[id].size() == 0) return 0;
  row = ram_reads[id].pop_front();
  return 1;
endfunction

function automatic void ram_read_done(int unsigned id, int unsigned row, ram_row_t value);
  ram_read_value[id][row] = value;
  ram_read_cycle[id][row] = tb_cycle;
endfunction

// Single-digit indices of the probe's instance path, outermost first
function automatic void ram_path_indices(int unsigned id, ref int index[$]);
  string path = ram_path[id];
  index.delete();
  for (int i = 0; i + 2 < path.len(); i++)
    if (path.getc(i) == "[" && path.getc(i + 2) == "]" && path.getc(i + 1) >= "0" && path.getc(i + 1) <= "9")
      index.push_back(path.getc(i + 1) - "0");
endfunction

// Tag or SF bank, or data way group, of one slice, or -1. The bank is the
// last index of a tag or SF path, and the bank and group the last two of a
// data path.
function automatic int ram_find(int unsigned slice, int unsigned kind, int unsigned bank, int unsigned group = 0);
  int index[$];
  for (int i = 0; i < ram_count; i++) begin
    int n;
    if (ram_slice[i] != slice || ram_kind[i] != kind) continue;
    ram_path_indices(i, index);
    n = index.size();
    if (kind == RAM_DATA) begin
      if (n >= 3 && index[n-2] == bank && index[n-1] == group) return i;
    end else if (n >= 2 && index[n-1] == bank) return i;
  end
  return -1;
endfunction

// =============================================================================
// Data-array reads, from blr_read_log at the wrapper ports
// =============================================================================
typedef struct {
  int unsigned slice;
  int unsigned set;
  int unsigned way;
  longint      cycle;
} data_read_t;

bit         data_read_log_on;
data_read_t data_read_log[$];
bit         data_write_log_on;
data_read_t data_write_log[$];

// Row {set >> 2, way % 4} of group way / 4 in bank set % 4
function automatic data_read_t data_access(int slice, int bank, int group, int row);
  return '{slice: slice, set: (row / 4) * BANKS + bank, way: group * 4 + row % 4, cycle: tb_cycle};
endfunction

function automatic void data_read_seen(int slice, int bank, int group, int row);
  if (data_read_log_on) data_read_log.push_back(data_access(slice, bank, group, row));
endfunction

function automatic void data_write_seen(int slice, int bank, int group, int row);
  if (data_write_log_on) data_write_log.push_back(data_access(slice, bank, group, row));
endfunction
