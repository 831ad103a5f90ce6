// =============================================================================
// blr_ram_1r1w.sv : 1R1W RAM wrapper, two-cycle read
// =============================================================================

`include "blr_assert.svh"
`include "blr_ram_backdoor.svh"

module blr_ram_1r1w #(
    parameter  int unsigned DEPTH       = 64,
    parameter  int unsigned WIDTH       = 32,
    parameter  bit          FORCE_MACRO = 1'b0,
    localparam int unsigned ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic              rvalid_o,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              sleep_i,
    input  logic              pgate_i
);

  import blr_ram_pkg::*;

  // Synthesis maps arrays over the flop limit, or any array with
  // FORCE_MACRO set, to macros. Simulation uses the flop model unless
  // BLR_RAM_MACROS asks for the tiled macro view.
`ifdef SYNTHESIS
  localparam bit MacroView = 1'b1;
`elsif BLR_RAM_MACROS
  localparam bit MacroView = 1'b1;
`else
  localparam bit MacroView = 1'b0;
`endif
  localparam bit UseMacros = MacroView && (FORCE_MACRO || DEPTH * WIDTH > FLOP_LIMIT_BITS);

  // ===========================================================================
  // Read pipeline
  // ===========================================================================
  logic             read_q;
  logic             rvalid_q;
  logic [WIDTH-1:0] rdata_d;
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q   <= 1'b0;
      rvalid_q <= 1'b0;
    end else begin
      read_q   <= re_i;
      rvalid_q <= read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      rdata_q <= rdata_d;
    end
  end

  assign rvalid_o = rvalid_q;
  assign rdata_o  = rdata_q;

  // ===========================================================================
  // Simulation state
  // ===========================================================================
`ifndef SYNTHESIS
  longint unsigned access_count;
  longint unsigned read_count;
  longint unsigned write_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_count <= '0;
      read_count   <= '0;
      write_count  <= '0;
    end else begin
      access_count <= access_count + longint'(re_i) + longint'(we_i);
      read_count   <= read_count + longint'(re_i);
      write_count  <= write_count + longint'(we_i);
    end
  end
`endif

  // ===========================================================================
  // Storage
  // ===========================================================================
  if (UseMacros) begin : g_macro
    localparam macro_e Macro = select_macro(DEPTH, WIDTH, 1'b1);
    localparam int unsigned MacroDepth = macro_depth(Macro);
    localparam int unsigned MacroWidth = macro_width(Macro);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = tile_rows(Macro, DEPTH);
    localparam int unsigned Columns = tile_columns(Macro, WIDTH);
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned WideW = Columns * MacroWidth;

    logic [MacroAddrW-1:0]            macro_raddr;
    logic [MacroAddrW-1:0]            macro_waddr;
    logic [      RowW-1:0]            read_row;
    logic [      RowW-1:0]            read_row_q;
    logic [      RowW-1:0]            write_row;
    logic [      Rows-1:0]            read_enable;
    logic [      Rows-1:0]            write_enable;
    logic [     WideW-1:0]            wdata_wide;
    /* verilator lint_off UNUSEDSIGNAL */
    // Padding bits of the last macro column are never read
    logic [      Rows-1:0][WideW-1:0] rdata_wide;
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split
    if (Rows > 1) begin : g_split
      assign macro_raddr = raddr_i[MacroAddrW-1:0];
      assign macro_waddr = waddr_i[MacroAddrW-1:0];
      assign read_row    = raddr_i[ADDR_W-1:MacroAddrW];
      assign write_row   = waddr_i[ADDR_W-1:MacroAddrW];
    end else begin : g_whole
      assign macro_raddr = MacroAddrW'(raddr_i);
      assign macro_waddr = MacroAddrW'(waddr_i);
      assign read_row    = '0;
      assign write_row   = '0;
    end

    assign wdata_wide = WideW'(wdata_i);

    // Macro array
    for (genvar r = 0; r < Rows; r++) begin : g_row
      assign read_enable[r]  = re_i && (read_row == RowW'(r));
      assign write_enable[r] = we_i && (write_row == RowW'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        blr_ram_1r1w_macro #(
            .MACRO(Macro)
        ) u_macro (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .re_i   (read_enable[r]),
            .raddr_i(macro_raddr),
            .rdata_o(rdata_wide[r][c*MacroWidth+:MacroWidth]),
            .we_i   (write_enable[r]),
            .waddr_i(macro_waddr),
            .wdata_i(wdata_wide[c*MacroWidth+:MacroWidth])
        );
      end
    end

    // Output row select
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_d = rdata_wide[read_row_q][WIDTH-1:0];

`ifndef SYNTHESIS
    `BLR_RAM_BACKDOOR_STUB(WIDTH)
`endif

  end else begin : g_flop
    logic [ WIDTH-1:0] mem_q   [DEPTH];
    logic [ADDR_W-1:0] raddr_q;

`ifndef SYNTHESIS
    logic pgate_q;

    always_ff @(posedge clk_i) begin
      pgate_q <= pgate_i;
    end

    function automatic logic [WIDTH-1:0] random_row();
      logic [WIDTH-1:0] value;
      logic [     31:0] word;
      word = '0;
      for (int unsigned position = 0; position < WIDTH; position++) begin
        if (position % 32 == 0) begin
          word = $urandom();
        end
        value[position] = word[position%32];
      end
      return value;
    endfunction

    `BLR_RAM_BACKDOOR(mem_q, DEPTH, WIDTH)
`endif

    // Power gating loses the contents, so the model scrambles every row
    // when pgate_i rises.
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
`ifndef SYNTHESIS
      if (pgate_i && !pgate_q) begin
        for (int unsigned index = 0; index < DEPTH; index++) begin
          mem_q[index] <= random_row();
        end
      end
`endif
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        raddr_q <= '0;
      end else if (re_i) begin
        raddr_q <= raddr_i;
      end
    end

    assign rdata_d = mem_q[raddr_q];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The assertion macros read rst_ni in disable iff, which Verilator counts
  // as a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(EnableKnown, {re_i, we_i})
  `BLR_ASSERT_KNOWN(PowerKnown, {sleep_i, pgate_i})
  `BLR_ASSERT(ReadAddrKnown, re_i |-> !$isunknown(raddr_i))
  `BLR_ASSERT(WriteAddrKnown, we_i |-> !$isunknown(waddr_i))
  `BLR_ASSERT(ReadAddrInRange, re_i |-> ({1'b0, raddr_i} < (ADDR_W + 1)'(DEPTH)))
  `BLR_ASSERT(WriteAddrInRange, we_i |-> ({1'b0, waddr_i} < (ADDR_W + 1)'(DEPTH)))
  `BLR_ASSERT(NoSameRowReadWrite, re_i && we_i |-> raddr_i != waddr_i)
  `BLR_ASSERT(NoAccessInSleep, re_i || we_i |-> !sleep_i)
  `BLR_ASSERT(NoAccessInWake, re_i || we_i |-> !$past(sleep_i) && !$past(sleep_i, 2))
  `BLR_ASSERT(NoAccessGated, re_i || we_i |-> !pgate_i)
  `BLR_ASSERT_IN_RESET(NoAccessInReset, !(re_i || we_i))
  `BLR_COVER(ReadWriteSameCycle, re_i && we_i)
  `BLR_COVER(AccessAtWake, (re_i || we_i) && $past(sleep_i, 3))
  /* verilator lint_on SYNCASYNCNET */

endmodule
