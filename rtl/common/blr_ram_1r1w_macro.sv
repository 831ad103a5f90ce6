// =============================================================================
// blr_ram_1r1w_macro.sv : one ASAP7 1R1W register-file macro
// =============================================================================

`include "blr_assert.svh"

module blr_ram_1r1w_macro #(
    parameter blr_ram_pkg::macro_e MACRO = blr_ram_pkg::FAKEREGFILE_64X64,
    localparam int unsigned DEPTH = blr_ram_pkg::macro_depth(MACRO),
    localparam int unsigned WIDTH = blr_ram_pkg::macro_width(MACRO),
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i
);

  // ===========================================================================
  // Macro
  // ===========================================================================
  // Both macro clocks run on clk_i. Pins are active high, and the write mask
  // is tied to all ones because the wrappers write full rows only.
  localparam logic [WIDTH-1:0] FullMask = '1;

  case (MACRO)
    blr_ram_pkg::FAKEREGFILE_32X46: begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (FullMask)
      );
    end
    blr_ram_pkg::FAKEREGFILE_64X64: begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (FullMask)
      );
    end
    blr_ram_pkg::FAKEREGFILE_128X64: begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (FullMask)
      );
    end
    default:
    begin : g_unknown
      $error("blr_ram_1r1w_macro: %0d is no 1R1W macro", MACRO);
    end
  endcase

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The assertion macros read rst_ni in disable iff, which Verilator counts
  // as a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(EnableKnown, {re_i, we_i})
  `BLR_ASSERT(ReadAddrKnown, re_i |-> !$isunknown(raddr_i))
  `BLR_ASSERT(WriteAddrKnown, we_i |-> !$isunknown(waddr_i))
  /* verilator lint_on SYNCASYNCNET */

endmodule
