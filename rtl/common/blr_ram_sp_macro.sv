// =============================================================================
// blr_ram_sp_macro.sv : one ASAP7 single-port RAM macro
// =============================================================================

`include "blr_assert.svh"

module blr_ram_sp_macro #(
    parameter blr_ram_pkg::macro_e MACRO = blr_ram_pkg::FAKERAM7_64X256,
    localparam int unsigned DEPTH = blr_ram_pkg::macro_depth(MACRO),
    localparam int unsigned WIDTH = blr_ram_pkg::macro_width(MACRO),
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              ce_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // ===========================================================================
  // Macro
  // ===========================================================================
  // Pins are active high. The macros have no write mask and no sleep pins.
  case (MACRO)
    blr_ram_pkg::FAKERAM7_64X21: begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    blr_ram_pkg::FAKERAM7_64X25: begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    blr_ram_pkg::FAKERAM7_64X28: begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    blr_ram_pkg::FAKERAM7_64X256: begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    blr_ram_pkg::FAKERAM7_128X64: begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    blr_ram_pkg::FAKERAM7_256X32: begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    blr_ram_pkg::FAKERAM7_256X34: begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    blr_ram_pkg::FAKERAM7_256X256: begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    blr_ram_pkg::FAKERAM7_2048X39: begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    default:
    begin : g_unknown
      $error("blr_ram_sp_macro: %0d is no single-port macro", MACRO);
    end
  endcase

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The assertion macros read rst_ni in disable iff, which Verilator counts
  // as a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(CeKnown, ce_i)
  `BLR_ASSERT(ControlKnown, ce_i |-> !$isunknown({we_i, addr_i}))
  /* verilator lint_on SYNCASYNCNET */

endmodule
