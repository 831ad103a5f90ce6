// =============================================================================
// blr_mem_wbb_check.sv : one WBB entry per line checker
// =============================================================================

`include "blr_check.svh"

module blr_mem_wbb_check
  import blr_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic       [WBB_ENTRIES-1:0] alloc_q,
    input line_addr_t [WBB_ENTRIES-1:0] addr_q
);

  // ===========================================================================
  // Entries holding one line
  // ===========================================================================
  logic shared_line;

  always_comb begin
    shared_line = 1'b0;
    for (int unsigned e = 0; e < WBB_ENTRIES; e++) begin
      for (int unsigned f = e + 1; f < WBB_ENTRIES; f++) begin
        if (alloc_q[e] && alloc_q[f] && addr_q[e] == addr_q[f]) begin
          shared_line = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  /* verilator lint_off SYNCASYNCNET */
  `BLR_CHECK(WbbOneEntryPerLine, !shared_line)
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind blr_mem_wbb blr_mem_wbb_check u_line_check (.*);
