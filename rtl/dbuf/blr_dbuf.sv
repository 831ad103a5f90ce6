// =============================================================================
// blr_dbuf.sv : data buffer, one line per home ID
// =============================================================================

`include "blr_assert.svh"

module blr_dbuf
  import blr_pkg::*;
#(
    parameter int unsigned CLEARS = 2
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Fill state clear at allocation
    input  id_pulse_t     [   CLEARS-1:0] clear_i,
    // Ingress DAT in (FILL_WRITE, FILL_SNOOP)
    input  logic                          dat_wr_valid_i,
    input  dbuf_wr_t                      dat_wr_i,
    output logic                          dat_wr_ready_o,
    output dbuf_wr_done_t                 dat_wr_done_o,
    // Data array read return (FILL_ARRAY)
    input  logic                          array_wr_valid_i,
    input  dbuf_wr_t                      array_wr_i,
    output logic                          array_wr_ready_o,
    // Memory read return (FILL_MEM)
    input  logic                          mem_wr_valid_i,
    input  dbuf_wr_t                      mem_wr_i,
    output logic                          mem_wr_ready_o,
    // Egress CompData read
    input  logic                          egress_rd_valid_i,
    input  logic          [HOME_ID_W-1:0] egress_rd_id_i,
    output logic                          egress_rd_ready_o,
    output logic                          egress_rd_data_valid_o,
    output logic          [ GRANULES-1:0] egress_rd_poison_o,
    output logic          [   LINE_W-1:0] egress_rd_data_o,
    // Data array write read
    input  logic                          array_rd_valid_i,
    input  logic          [HOME_ID_W-1:0] array_rd_id_i,
    output logic                          array_rd_ready_o,
    output logic                          array_rd_data_valid_o,
    output logic          [ GRANULES-1:0] array_rd_poison_o,
    output logic          [   LINE_W-1:0] array_rd_data_o,
    // Memory port WBB fill read
    input  logic                          mem_rd_valid_i,
    input  logic          [HOME_ID_W-1:0] mem_rd_id_i,
    output logic                          mem_rd_ready_o,
    output logic                          mem_rd_data_valid_o,
    output logic          [ GRANULES-1:0] mem_rd_poison_o,
    output logic          [   LINE_W-1:0] mem_rd_data_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned Lines = HOME_IDS / Banks;
  localparam int unsigned RowW = $clog2(Lines);
  localparam int unsigned Clients = 3;
  localparam int unsigned ClientW = $clog2(Clients);

  // Client order of the fill and read ports
  localparam int unsigned FillDat = 0;
  localparam int unsigned FillArray = 1;
  localparam int unsigned FillMem = 2;
  localparam int unsigned ReadEgress = 0;
  localparam int unsigned ReadArray = 1;
  localparam int unsigned ReadMem = 2;

  // ===========================================================================
  // DAT-in request stage
  // ===========================================================================
  // Two registered slots take the DAT-in writes, so the RAM enables start at
  // a flop and the ready returned to the ingress is a flop. The head is
  // always slot 0, so the banks see it without a mux.
  logic     [        1:0] stage_count_q;
  logic     [        1:0] stage_count_d;
  logic                   stage_ready_q;
  dbuf_wr_t               stage_head_q;
  dbuf_wr_t               stage_next_q;
  logic                   stage_push;
  logic                   stage_pop;
  logic                   head_valid;
  logic                   next_valid;
  logic                   head_drains;

  assign head_valid = stage_count_q != '0;
  assign next_valid = stage_count_q == 2'd2;
  assign stage_push = dat_wr_valid_i && stage_ready_q;
  assign stage_pop  = head_valid && head_drains;

  always_comb begin
    stage_count_d = stage_count_q;
    if (stage_push && !stage_pop) begin
      stage_count_d = stage_count_q + 1'b1;
    end else if (stage_pop && !stage_push) begin
      stage_count_d = stage_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_count_q <= '0;
      stage_ready_q <= 1'b0;
    end else begin
      stage_count_q <= stage_count_d;
      stage_ready_q <= stage_count_d != 2'd2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_pop) begin
      if (next_valid) begin
        stage_head_q <= stage_next_q;
      end else if (stage_push) begin
        stage_head_q <= dat_wr_i;
      end
      if (next_valid && stage_push) begin
        stage_next_q <= dat_wr_i;
      end
    end else if (stage_push) begin
      if (head_valid) begin
        stage_next_q <= dat_wr_i;
      end else begin
        stage_head_q <= dat_wr_i;
      end
    end
  end

  assign dat_wr_ready_o = stage_ready_q;

  // ===========================================================================
  // Port gathering
  // ===========================================================================
  // Write data goes to its own region. Snoop, array and memory data share
  // the fill region, where snoop data wins.
  logic                                  dat_is_write;
  logic     [Clients-1:0]                fill_valid;
  dbuf_wr_t [Clients-1:0]                fill_req;
  logic     [Clients-1:0]                read_valid;
  logic     [Clients-1:0][HOME_ID_W-1:0] read_id;
  logic     [Clients-1:0]                read_waits;

  assign dat_is_write = stage_head_q.src == FILL_WRITE;

  assign fill_valid[FillDat] = head_valid && !dat_is_write;
  assign fill_valid[FillArray] = array_wr_valid_i;
  assign fill_valid[FillMem] = mem_wr_valid_i;
  assign fill_req[FillDat]   = stage_head_q;
  assign fill_req[FillArray]   = array_wr_i;
  assign fill_req[FillMem]   = mem_wr_i;

  assign read_id[ReadEgress]    = egress_rd_id_i;
  assign read_id[ReadArray]    = array_rd_id_i;
  assign read_id[ReadMem]    = mem_rd_id_i;

  // The ingress reports a write to its tracker when the stage takes it, so a
  // read of a line whose data still waits in the stage is held back.
  for (genvar client = 0; client < Clients; client++) begin : g_read_wait
    assign read_waits[client] = (head_valid && stage_head_q.id == read_id[client]) ||
                                (next_valid && stage_next_q.id == read_id[client]);
  end

  assign read_valid[ReadEgress] = egress_rd_valid_i && !read_waits[ReadEgress];
  assign read_valid[ReadArray]  = array_rd_valid_i && !read_waits[ReadArray];
  assign read_valid[ReadMem]    = mem_rd_valid_i && !read_waits[ReadMem];

  // ===========================================================================
  // Banks by home ID parity
  // ===========================================================================
  logic [Banks-1:0][ Clients-1:0] bank_fill_ready;
  logic [Banks-1:0][ Clients-1:0] bank_read_ready;
  logic [Banks-1:0]               bank_data_valid;
  logic [Banks-1:0][ ClientW-1:0] bank_data_client;
  logic [Banks-1:0][GRANULES-1:0] bank_data_poison;
  logic [Banks-1:0][  LINE_W-1:0] bank_data;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic      [Clients-1:0]               fill_valid_here;
    logic      [Clients-1:0][    RowW-1:0] fill_row;
    fill_src_e [Clients-1:0]               fill_src;
    logic      [Clients-1:0][GRANULES-1:0] fill_poison;
    logic      [Clients-1:0][  LINE_W-1:0] fill_data;
    logic      [Clients-1:0]               read_valid_here;
    logic      [Clients-1:0][    RowW-1:0] read_row;

    logic      [ CLEARS-1:0]               clear_here;
    logic      [ CLEARS-1:0][    RowW-1:0] clear_row;

    for (genvar index = 0; index < CLEARS; index++) begin : g_clear
      assign clear_here[index] = clear_i[index].valid && clear_i[index].id[0] == 1'(bank);
      assign clear_row[index]  = clear_i[index].id[HOME_ID_W-1:1];
    end

    for (genvar client = 0; client < Clients; client++) begin : g_client
      assign fill_valid_here[client] = fill_valid[client] && fill_req[client].id[0] == 1'(bank);
      assign fill_row[client]        = fill_req[client].id[HOME_ID_W-1:1];
      assign fill_src[client]        = fill_req[client].src;
      assign fill_poison[client]     = fill_req[client].poison;
      assign fill_data[client]       = fill_req[client].data;
      assign read_valid_here[client] = read_valid[client] && read_id[client][0] == 1'(bank);
      assign read_row[client]        = read_id[client][HOME_ID_W-1:1];
    end

    blr_dbuf_bank #(
        .LINES  (Lines),
        .CLIENTS(Clients),
        .CLEARS (CLEARS)
    ) u_bank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .clear_i       (clear_here),
        .clear_row_i   (clear_row),
        .write_valid_i (head_valid && dat_is_write && stage_head_q.id[0] == 1'(bank)),
        .write_row_i   (stage_head_q.id[HOME_ID_W-1:1]),
        .write_be_i    (stage_head_q.be),
        .write_poison_i(stage_head_q.poison),
        .write_data_i  (stage_head_q.data),
        .fill_valid_i  (fill_valid_here),
        .fill_row_i    (fill_row),
        .fill_src_i    (fill_src),
        .fill_poison_i (fill_poison),
        .fill_data_i   (fill_data),
        .fill_ready_o  (bank_fill_ready[bank]),
        .read_valid_i  (read_valid_here),
        .read_row_i    (read_row),
        .read_ready_o  (bank_read_ready[bank]),
        .data_valid_o  (bank_data_valid[bank]),
        .data_client_o (bank_data_client[bank]),
        .data_poison_o (bank_data_poison[bank]),
        .data_o        (bank_data[bank])
    );
  end

  // ===========================================================================
  // Ready
  // ===========================================================================
  logic [Clients-1:0] fill_ready;
  logic [Clients-1:0] read_ready;

  assign fill_ready = bank_fill_ready[0] | bank_fill_ready[1];
  assign read_ready = bank_read_ready[0] | bank_read_ready[1];

  assign head_drains = dat_is_write || fill_ready[FillDat];
  assign array_wr_ready_o = fill_ready[FillArray];
  assign mem_wr_ready_o = fill_ready[FillMem];
  assign egress_rd_ready_o = read_ready[ReadEgress];
  assign array_rd_ready_o = read_ready[ReadArray];
  assign mem_rd_ready_o = read_ready[ReadMem];

  // ===========================================================================
  // Read data
  // ===========================================================================
  // A client has at most one read in flight per cycle, so at most one bank
  // returns data for it in any cycle.
  logic [Clients-1:0]               client_valid;
  logic [Clients-1:0][GRANULES-1:0] client_poison;
  logic [Clients-1:0][  LINE_W-1:0] client_data;

  always_comb begin
    for (int unsigned client = 0; client < Clients; client++) begin
      client_valid[client]  = 1'b0;
      client_poison[client] = bank_data_poison[0];
      client_data[client]   = bank_data[0];
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (bank_data_valid[bank] && bank_data_client[bank] == ClientW'(client)) begin
          client_valid[client]  = 1'b1;
          client_poison[client] = bank_data_poison[bank];
          client_data[client]   = bank_data[bank];
        end
      end
    end
  end

  assign egress_rd_data_valid_o = client_valid[ReadEgress];
  assign egress_rd_poison_o     = client_poison[ReadEgress];
  assign egress_rd_data_o       = client_data[ReadEgress];
  assign array_rd_data_valid_o  = client_valid[ReadArray];
  assign array_rd_poison_o      = client_poison[ReadArray];
  assign array_rd_data_o        = client_data[ReadArray];
  assign mem_rd_data_valid_o    = client_valid[ReadMem];
  assign mem_rd_poison_o        = client_poison[ReadMem];
  assign mem_rd_data_o          = client_data[ReadMem];

  // ===========================================================================
  // Write done
  // ===========================================================================
  dbuf_wr_done_t done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      done_q.valid <= stage_pop;
      done_q.id    <= stage_head_q.id;
      done_q.src   <= stage_head_q.src;
    end
  end

  assign dat_wr_done_o = done_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef BLR_NO_SVA
  logic               ids_in_range;
  logic [Clients-1:0] read_valid_i_raw;

  assign read_valid_i_raw = {mem_rd_valid_i, array_rd_valid_i, egress_rd_valid_i};

  always_comb begin
    ids_in_range = !(dat_wr_valid_i && dat_wr_i.id >= HOME_ID_W'(HOME_IDS));
    for (int unsigned client = 0; client < Clients; client++) begin
      if (read_valid_i_raw[client] && read_id[client] >= HOME_ID_W'(HOME_IDS)) begin
        ids_in_range = 1'b0;
      end
    end
    for (int unsigned client = 0; client < Clients; client++) begin
      if (fill_valid[client] && fill_req[client].id >= HOME_ID_W'(HOME_IDS)) begin
        ids_in_range = 1'b0;
      end
    end
  end
`endif

  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(ValidsKnown, {dat_wr_valid_i, array_wr_valid_i, mem_wr_valid_i,
                                  egress_rd_valid_i, array_rd_valid_i, mem_rd_valid_i})
  `BLR_ASSERT(DatHeld, dat_wr_valid_i && !dat_wr_ready_o |=> dat_wr_valid_i && $stable(dat_wr_i))
  `BLR_ASSERT(ArrayHeld, array_wr_valid_i && !array_wr_ready_o |=> array_wr_valid_i && $stable
                         (array_wr_i))
  `BLR_ASSERT(MemHeld, mem_wr_valid_i && !mem_wr_ready_o |=> mem_wr_valid_i && $stable(mem_wr_i))
  `BLR_ASSERT(EgressReadHeld,
              egress_rd_valid_i && !egress_rd_ready_o |=> egress_rd_valid_i && $stable
              (egress_rd_id_i))
  `BLR_ASSERT(ArrayReadHeld, array_rd_valid_i && !array_rd_ready_o |=> array_rd_valid_i && $stable
                             (array_rd_id_i))
  `BLR_ASSERT(MemReadHeld, mem_rd_valid_i && !mem_rd_ready_o |=> mem_rd_valid_i && $stable
                           (mem_rd_id_i))
  `BLR_ASSERT(DatSource, dat_wr_valid_i |-> dat_wr_i.src inside {FILL_WRITE, FILL_SNOOP})
  `BLR_ASSERT(ArraySource, array_wr_valid_i |-> array_wr_i.src == FILL_ARRAY)
  `BLR_ASSERT(MemSource, mem_wr_valid_i |-> mem_wr_i.src == FILL_MEM)
  `BLR_ASSERT(IdsInRange, ids_in_range)
  `BLR_ASSERT(StageNotOverfilled, stage_count_q != 2'd3)
  `BLR_ASSERT(StageReadyMeansRoom, stage_ready_q |-> stage_count_q != 2'd2)
  `BLR_ASSERT(
      OneReturnPerClient,
      bank_data_valid[0] && bank_data_valid[1] |-> bank_data_client[0] != bank_data_client[1])
  `BLR_COVER(AllWritesTogether, dat_wr_valid_i && array_wr_valid_i && mem_wr_valid_i)
  `BLR_COVER(AllReadsTogether, egress_rd_valid_i && array_rd_valid_i && mem_rd_valid_i)

  for (genvar index = 0; index < CLEARS; index++) begin : g_clear_check
    `BLR_ASSERT_KNOWN(ClearKnown, clear_i[index].valid)
    `BLR_ASSERT(ClearInRange, clear_i[index].valid |-> clear_i[index].id < HOME_ID_W'(HOME_IDS))
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
