// =============================================================================
// fakeregfile_32x46.v : ASAP7 fakeregfile_32x46 port blackbox
// =============================================================================

// Port declarations only, so Verilator lint sees undriven and unused pins.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
(* blackbox *)
module fakeregfile_32x46 (
    input rclk,
    input wclk,
    input ren_in,
    input [4:0] raddr_in,
    output [45:0] rdata_out,
    input wen_in,
    input [4:0] waddr_in,
    input [45:0] wdata_in,
    input [45:0] wmask_in
);
endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
