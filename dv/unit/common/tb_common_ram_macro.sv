// =============================================================================
// tb_common_ram_macro.sv : RAM wrapper test, tiled macro view
// =============================================================================

// Built with BLR_RAM_MACROS and the behavioural macro models, so the tiling,
// row select and output mux of the synthesis view are simulated. Power
// gating is not modelled by the macros, so loss is not checked here.
module tb_common_ram_macro;

  localparam int unsigned Checkers = 8;
  localparam int unsigned WatchdogCycles = 40000;

  logic                clk;
  logic [Checkers-1:0] done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Instances
  // ===========================================================================
  // Tag bank: two rows of three fakeram7_256x256
  tb_ram_sp_check #(
      .DEPTH     (512),
      .WIDTH     (752),
      .CHECK_LOSS(1'b0),
      .STREAM    (11)
  ) u_sp_tag (
      .clk_i (clk),
      .done_o(done[0])
  );

  // Data way group: fifteen fakeram7_2048x39
  tb_ram_sp_check #(
      .DEPTH     (2048),
      .WIDTH     (576),
      .CHECK_LOSS(1'b0),
      .STREAM    (12)
  ) u_sp_data (
      .clk_i (clk),
      .done_o(done[1])
  );

  // Reduced tag bank: three fakeram7_64x256
  tb_ram_sp_check #(
      .DEPTH     (64),
      .WIDTH     (752),
      .CHECK_LOSS(1'b0),
      .STREAM    (13)
  ) u_sp_tag_small (
      .clk_i (clk),
      .done_o(done[2])
  );

  // Reduced data way group: three fakeram7_256x256
  tb_ram_sp_check #(
      .DEPTH     (256),
      .WIDTH     (576),
      .CHECK_LOSS(1'b0),
      .STREAM    (14)
  ) u_sp_data_small (
      .clk_i (clk),
      .done_o(done[3])
  );

  // Data buffer bank: ten fakeregfile_64x64, 56 of 64 rows used
  tb_ram_1r1w_check #(
      .DEPTH     (56),
      .WIDTH     (584),
      .CHECK_LOSS(1'b0),
      .STREAM    (15)
  ) u_1r1w_dbuf (
      .clk_i (clk),
      .done_o(done[4])
  );

  // Two rows of two fakeregfile_128x64, the last row partly used
  tb_ram_1r1w_check #(
      .DEPTH     (200),
      .WIDTH     (100),
      .CHECK_LOSS(1'b0),
      .STREAM    (16)
  ) u_1r1w_rows (
      .clk_i (clk),
      .done_o(done[5])
  );

  // Write-back buffer: nine fakeregfile_64x64
  tb_ram_1r1w_check #(
      .DEPTH     (16),
      .WIDTH     (520),
      .CHECK_LOSS(1'b0),
      .STREAM    (17)
  ) u_1r1w_wbb (
      .clk_i (clk),
      .done_o(done[6])
  );

  // Tracker payload below the flop limit, forced onto one fakeregfile_128x64
  tb_ram_1r1w_check #(
      .DEPTH      (96),
      .WIDTH      (37),
      .CHECK_LOSS (1'b0),
      .FORCE_MACRO(1'b1),
      .STREAM     (18)
  ) u_1r1w_payload (
      .clk_i (clk),
      .done_o(done[7])
  );

  // ===========================================================================
  // Macro choice
  // ===========================================================================
  // Reference rule: the macro type giving the fewest macros, then the least
  // area, with depth, width and area typed from the liberty files.
  typedef struct {
    int unsigned depth;
    int unsigned width;
    real         area;
  } macro_t;

  function automatic macro_t reference_macro(input int unsigned depth, input int unsigned width,
                                             input bit two_port);
    macro_t candidates[$];
    macro_t best;
    int unsigned best_count;
    real best_area;
    if (two_port) begin
      candidates = '{'{32, 46, 82.413}, '{64, 64, 229.324}, '{128, 64, 275.188}};
    end else begin
      candidates = '{
          '{64, 21, 56.435},
          '{64, 25, 67.185},
          '{64, 28, 75.247},
          '{64, 256, 1517.411},
          '{128, 64, 343.985},
          '{256, 32, 343.985},
          '{256, 34, 365.484},
          '{256, 256, 2751.883},
          '{2048, 39, 3353.857}
      };
    end
    best_count = 0;
    foreach (candidates[index]) begin
      int unsigned count;
      real area;
      count = ((depth + candidates[index].depth - 1) / candidates[index].depth) *
          ((width + candidates[index].width - 1) / candidates[index].width);
      area = count * candidates[index].area;
      if (best_count == 0 || count < best_count || (count == best_count && area < best_area)) begin
        best       = candidates[index];
        best_count = count;
        best_area  = area;
      end
    end
    return best;
  endfunction

  task automatic check_tiling(input string name, input int unsigned depth, input int unsigned width,
                              input bit two_port, input int unsigned macro_depth,
                              input int unsigned macro_width, input int unsigned rows,
                              input int unsigned columns);
    macro_t expected;
    expected = reference_macro(depth, width, two_port);
    if (macro_depth != expected.depth || macro_width != expected.width ||
        rows != (depth + expected.depth - 1) / expected.depth ||
        columns != (width + expected.width - 1) / expected.width)
      $fatal(
          1,
          "%s: %0dx%0d tiled as %0d by %0d of %0dx%0d, expected %0dx%0d",
          name,
          depth,
          width,
          rows,
          columns,
          macro_depth,
          macro_width,
          expected.depth,
          expected.width
      );
    $display("%s: %0dx%0d is %0d by %0d macros of %0dx%0d", name, depth, width, rows, columns,
             macro_depth, macro_width);
  endtask

  initial begin
    check_tiling("tag", 512, 752, 1'b0, u_sp_tag.u_dut.g_macro.MacroDepth,
                 u_sp_tag.u_dut.g_macro.MacroWidth, u_sp_tag.u_dut.g_macro.Rows,
                 u_sp_tag.u_dut.g_macro.Columns);
    check_tiling("data", 2048, 576, 1'b0, u_sp_data.u_dut.g_macro.MacroDepth,
                 u_sp_data.u_dut.g_macro.MacroWidth, u_sp_data.u_dut.g_macro.Rows,
                 u_sp_data.u_dut.g_macro.Columns);
    check_tiling("tag 256 sets", 64, 752, 1'b0, u_sp_tag_small.u_dut.g_macro.MacroDepth,
                 u_sp_tag_small.u_dut.g_macro.MacroWidth, u_sp_tag_small.u_dut.g_macro.Rows,
                 u_sp_tag_small.u_dut.g_macro.Columns);
    check_tiling("data 256 sets", 256, 576, 1'b0, u_sp_data_small.u_dut.g_macro.MacroDepth,
                 u_sp_data_small.u_dut.g_macro.MacroWidth, u_sp_data_small.u_dut.g_macro.Rows,
                 u_sp_data_small.u_dut.g_macro.Columns);
    check_tiling("data buffer", 56, 584, 1'b1, u_1r1w_dbuf.u_dut.g_macro.MacroDepth,
                 u_1r1w_dbuf.u_dut.g_macro.MacroWidth, u_1r1w_dbuf.u_dut.g_macro.Rows,
                 u_1r1w_dbuf.u_dut.g_macro.Columns);
    check_tiling("two rows", 200, 100, 1'b1, u_1r1w_rows.u_dut.g_macro.MacroDepth,
                 u_1r1w_rows.u_dut.g_macro.MacroWidth, u_1r1w_rows.u_dut.g_macro.Rows,
                 u_1r1w_rows.u_dut.g_macro.Columns);
    check_tiling("wbb", 16, 520, 1'b1, u_1r1w_wbb.u_dut.g_macro.MacroDepth,
                 u_1r1w_wbb.u_dut.g_macro.MacroWidth, u_1r1w_wbb.u_dut.g_macro.Rows,
                 u_1r1w_wbb.u_dut.g_macro.Columns);
    check_tiling("payload", 96, 37, 1'b1, u_1r1w_payload.u_dut.g_macro.MacroDepth,
                 u_1r1w_payload.u_dut.g_macro.MacroWidth, u_1r1w_payload.u_dut.g_macro.Rows,
                 u_1r1w_payload.u_dut.g_macro.Columns);
  end

  // ===========================================================================
  // Watchdog and verdict
  // ===========================================================================
  initial begin
    int unsigned cycles;
    cycles = 0;
    @(posedge clk);
    while (done != '1) begin
      @(posedge clk);
      cycles++;
      if (cycles > WatchdogCycles) $fatal(1, "watchdog: checkers done %b", done);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
