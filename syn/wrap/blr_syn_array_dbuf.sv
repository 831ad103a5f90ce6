// =============================================================================
// blr_syn_array_dbuf.sv : data array and data buffer joined for timing
// =============================================================================

// The two units are connected as in blr_slice, so that synthesis times the
// paths between them without the port delays of the constraints.
module blr_syn_array_dbuf
  import blr_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic         [PASS_BANK_CMDS-1:0] pass_cmd_valid_i,
    input  bank_t                             pass_cmd_bank_i,
    input  bank_cmd_t    [PASS_BANK_CMDS-1:0] pass_cmd_i,
    input  bank_drain_t                       pass_drain_i,
    output logic         [         BANKS-1:0] bankq_free_o,
    output logic         [         BANKS-1:0] bank_drain_free_o,
    input  logic         [         BANKS-1:0] wr_cmd_valid_i,
    input  bank_cmd_t    [         BANKS-1:0] wr_cmd_i,
    output logic         [         BANKS-1:0] wr_cmd_ready_o,
    output logic                              wbb_fill_valid_o,
    output wbb_fill_t                         wbb_fill_o,
    input  logic                              wbb_fill_ready_i,
    output id_pulse_t    [         BANKS-1:0] rd_done_o,
    output id_pulse_t    [         BANKS-1:0] wr_done_o,
    output err_report_t                       err_o,
    output scrub_check_t                      check_o,
    input  logic         [  SLEEP_IDLE_W-1:0] sleep_idle_i,
    input  logic         [         BANKS-1:0] bank_wake_i,
    input  logic         [    WAY_GROUPS-1:0] group_gate_i,
    output logic         [         BANKS-1:0] bank_clk_en_o,
    output logic         [         BANKS-1:0] bank_asleep_o,
    input  id_pulse_t    [1:0]                clear_i,
    input  logic                              dat_wr_valid_i,
    input  dbuf_wr_t                          dat_wr_i,
    output logic                              dat_wr_ready_o,
    output dbuf_wr_done_t                     dat_wr_done_o,
    input  logic                              mem_wr_valid_i,
    input  dbuf_wr_t                          mem_wr_i,
    output logic                              mem_wr_ready_o,
    input  logic                              egress_rd_valid_i,
    input  logic          [HOME_ID_W-1:0]     egress_rd_id_i,
    output logic                              egress_rd_ready_o,
    output logic                              egress_rd_data_valid_o,
    output logic          [ GRANULES-1:0]     egress_rd_poison_o,
    output logic          [   LINE_W-1:0]     egress_rd_data_o,
    input  logic                              mem_rd_valid_i,
    input  logic          [HOME_ID_W-1:0]     mem_rd_id_i,
    output logic                              mem_rd_ready_o,
    output logic                              mem_rd_data_valid_o,
    output logic          [ GRANULES-1:0]     mem_rd_poison_o,
    output logic          [   LINE_W-1:0]     mem_rd_data_o
);
  logic                 arr_rd_valid, arr_rd_ready, arr_rd_data_valid;
  logic [HOME_ID_W-1:0] arr_rd_id;
  logic [ GRANULES-1:0] arr_rd_poison;
  logic [   LINE_W-1:0] arr_rd_data;
  logic                 arr_wr_valid, arr_wr_ready;
  dbuf_wr_t             arr_wr;

  blr_data_array u_data_array (
      .clk_i, .rst_ni, .pass_cmd_valid_i, .pass_cmd_bank_i, .pass_cmd_i, .pass_drain_i,
      .bankq_free_o, .bank_drain_free_o, .wr_cmd_valid_i, .wr_cmd_i, .wr_cmd_ready_o,
      .dbuf_rd_valid_o(arr_rd_valid), .dbuf_rd_id_o(arr_rd_id), .dbuf_rd_ready_i(arr_rd_ready),
      .dbuf_rd_data_valid_i(arr_rd_data_valid), .dbuf_rd_poison_i(arr_rd_poison),
      .dbuf_rd_data_i(arr_rd_data), .dbuf_wr_valid_o(arr_wr_valid), .dbuf_wr_o(arr_wr),
      .dbuf_wr_ready_i(arr_wr_ready), .wbb_fill_valid_o, .wbb_fill_o, .wbb_fill_ready_i,
      .rd_done_o, .wr_done_o, .err_o, .check_o, .sleep_idle_i, .bank_wake_i, .group_gate_i,
      .bank_clk_en_o, .bank_asleep_o);

  blr_dbuf u_dbuf (
      .clk_i, .rst_ni, .clear_i, .dat_wr_valid_i, .dat_wr_i, .dat_wr_ready_o, .dat_wr_done_o,
      .array_wr_valid_i(arr_wr_valid), .array_wr_i(arr_wr), .array_wr_ready_o(arr_wr_ready),
      .mem_wr_valid_i, .mem_wr_i, .mem_wr_ready_o,
      .egress_rd_valid_i, .egress_rd_id_i, .egress_rd_ready_o, .egress_rd_data_valid_o,
      .egress_rd_poison_o, .egress_rd_data_o,
      .array_rd_valid_i(arr_rd_valid), .array_rd_id_i(arr_rd_id), .array_rd_ready_o(arr_rd_ready),
      .array_rd_data_valid_o(arr_rd_data_valid), .array_rd_poison_o(arr_rd_poison),
      .array_rd_data_o(arr_rd_data),
      .mem_rd_valid_i, .mem_rd_id_i, .mem_rd_ready_o, .mem_rd_data_valid_o, .mem_rd_poison_o,
      .mem_rd_data_o);
endmodule
