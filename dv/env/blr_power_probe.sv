// =============================================================================
// blr_power_probe.sv : RAM enables, gating and clock-gate enables
// =============================================================================

// Bound into every blr_ram_sp. Tag banks, SF banks and data way groups are
// told apart by their row width, and the slice index comes from the path.
// The wrapper's own clock is the bank's gated clock, which stops while the
// bank is idle, so the probe samples on the free-running testbench clock to
// count every gated cycle.
module blr_ram_power_probe
  import blr_pkg::*;
#(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 64
) (
  input logic             free_clk_i,
  input logic             sleep_i,
  input logic             pgate_i,
  input longint unsigned  access_count
);

  int                    id = -1;
  blr_tb_pkg::ram_flip_t flip;
  int unsigned           row;

  initial begin
    string       path = $sformatf("%m");
    int          slice = -1;
    int unsigned kind;
    slice = blr_tb_pkg::slice_of_path(path);
    kind = WIDTH == LINE_CW   ? blr_tb_pkg::RAM_DATA
         : WIDTH == TAG_ROW_W ? blr_tb_pkg::RAM_TAG
         : WIDTH == SF_ROW_W  ? blr_tb_pkg::RAM_SF
         : blr_tb_pkg::RAM_OTHER;
    if (slice >= 0 && kind != blr_tb_pkg::RAM_OTHER)
      id = blr_tb_pkg::ram_register(slice, kind, DEPTH, WIDTH, path);
  end

  always @(posedge free_clk_i)
    if (id >= 0) begin
      blr_tb_pkg::ram_access[id] = access_count;
      blr_tb_pkg::ram_gated[id]  = pgate_i === 1'b1;
      blr_tb_pkg::ram_sleep[id]  = sleep_i === 1'b1;
      if (pgate_i === 1'b1) blr_tb_pkg::ram_gated_cycles[id]++;

      // Test-only error injection and reads through the model's backdoor
      while (blr_tb_pkg::ram_flip_next(id, flip)) begin
        blr_ram_sp.g_flop.backdoor_flip(flip.row, flip.bit_index);
        blr_tb_pkg::ram_flips_done++;
      end
      while (blr_tb_pkg::ram_read_next(id, row))
        blr_tb_pkg::ram_read_done(id, row, blr_tb_pkg::ram_row_t'(blr_ram_sp.g_flop.backdoor_read(row)));
    end

endmodule

// Bound into blr_data_array: the bank clock-gate enables and the group gates
module blr_bank_power_probe
  import blr_pkg::*;
(
  input logic                  clk_i,
  input logic [BANKS-1:0]      bank_clk_en,
  input logic [WAY_GROUPS-1:0] group_gate
);

  int slice = -1;

  initial begin
    string path = $sformatf("%m");
    slice = blr_tb_pkg::slice_of_path(path);
    if (slice >= 0) blr_tb_pkg::bank_probe_found[slice] = 1'b1;
  end

  always @(posedge clk_i)
    if (slice >= 0) begin
      blr_tb_pkg::bank_cycles[slice]++;
      for (int b = 0; b < BANKS; b++)
        if (bank_clk_en[b] !== 1'b0) blr_tb_pkg::bank_en_cycles[slice][b]++;
      blr_tb_pkg::group_gate_now[slice] = group_gate;
    end

endmodule

// Bound into the snoop engine and the memory port: how often the unit's own
// clock gate is off, counted on the core clock the gate sits behind
module blr_unit_gate_probe #(
  parameter string UNIT = "unit"
) (
  input logic clk_i,
  input logic rst_ni,
  input logic busy_i
);

  int              slice = -1;
  longint unsigned cycles;
  longint unsigned off_cycles;

  initial slice = blr_tb_pkg::slice_of_path($sformatf("%m"));

  always @(posedge clk_i)
    if (rst_ni === 1'b1) begin
      cycles++;
      if (busy_i !== 1'b1) off_cycles++;
    end

  final
    if (slice >= 0)
      $display("GATE slice %0d %s: off in %0d of %0d core clock cycles (%.3f)", slice, UNIT,
               off_cycles, cycles, cycles == 0 ? 0.0 : real'(off_cycles) / real'(cycles));

endmodule
