// =============================================================================
// tb_common_ram_neg.sv : RAM wrapper misuse, expected to fail
// =============================================================================

// Runs legal traffic, then one misuse picked by +neg=NAME. The wrapper's
// assertion must stop the simulation. Reaching the end is a failure, and
// this test never prints the pass line.
module tb_common_ram_neg;

  localparam int unsigned Depth = 16;
  localparam int unsigned Width = 32;
  localparam int unsigned AddrW = $clog2(Depth);

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Devices under test
  // ===========================================================================
  logic             sp_req;
  logic             sp_we;
  logic [AddrW-1:0] sp_addr;
  logic [Width-1:0] sp_wdata;
  logic             sp_rvalid;
  logic [Width-1:0] sp_rdata;
  logic             sp_sleep;
  logic             sp_pgate;

  blr_ram_sp #(
      .DEPTH(Depth),
      .WIDTH(Width)
  ) u_sp (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .req_i   (sp_req),
      .we_i    (sp_we),
      .addr_i  (sp_addr),
      .wdata_i (sp_wdata),
      .rvalid_o(sp_rvalid),
      .rdata_o (sp_rdata),
      .sleep_i (sp_sleep),
      .pgate_i (sp_pgate)
  );

  logic             rf_re;
  logic [AddrW-1:0] rf_raddr;
  logic             rf_rvalid;
  logic [Width-1:0] rf_rdata;
  logic             rf_we;
  logic [AddrW-1:0] rf_waddr;
  logic [Width-1:0] rf_wdata;

  blr_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(Width)
  ) u_1r1w (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .re_i    (rf_re),
      .raddr_i (rf_raddr),
      .rvalid_o(rf_rvalid),
      .rdata_o (rf_rdata),
      .we_i    (rf_we),
      .waddr_i (rf_waddr),
      .wdata_i (rf_wdata),
      .sleep_i (1'b0),
      .pgate_i (1'b0)
  );

  // ===========================================================================
  // Helpers
  // ===========================================================================
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic idle();
    sp_req   = 1'b0;
    sp_we    = 1'b0;
    sp_addr  = '0;
    sp_wdata = '0;
    rf_re    = 1'b0;
    rf_raddr = '0;
    rf_we    = 1'b0;
    rf_waddr = '0;
    rf_wdata = '0;
  endtask

  task automatic sp_access(input bit write, input int unsigned row);
    sp_req   = 1'b1;
    sp_we    = write;
    sp_addr  = AddrW'(row);
    sp_wdata = $urandom();
  endtask

  // Legal use: traffic, a sleep with a full two-cycle wake, a power gate
  task automatic legal_traffic();
    for (int unsigned cycle = 0; cycle < 20; cycle++) begin
      idle();
      sp_access(cycle[0], cycle % Depth);
      rf_re    = 1'b1;
      rf_raddr = AddrW'(cycle % Depth);
      rf_we    = 1'b1;
      rf_waddr = AddrW'((cycle + 1) % Depth);
      rf_wdata = $urandom();
      step();
    end
    idle();
    sp_sleep = 1'b1;
    repeat (3) step();
    sp_sleep = 1'b0;
    repeat (2) step();
    sp_access(1'b0, 3);
    step();
    idle();
    sp_pgate = 1'b1;
    repeat (2) step();
    sp_pgate = 1'b0;
    sp_access(1'b1, 3);
    step();
    idle();
    repeat (3) step();
    $display("legal traffic done");
  endtask

  // ===========================================================================
  // Scenario
  // ===========================================================================
  initial begin
    string scenario;
    if (!$value$plusargs("neg=%s", scenario)) $fatal(1, "no +neg=NAME given");

    idle();
    sp_sleep = 1'b0;
    sp_pgate = 1'b0;
    rst_n    = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
    step();
    legal_traffic();

    case (scenario)
      "sleep": begin
        sp_sleep = 1'b1;
        step();
        sp_access(1'b0, 1);
      end
      "wake": begin
        sp_sleep = 1'b1;
        repeat (2) step();
        sp_sleep = 1'b0;
        step();
        sp_access(1'b0, 1);
      end
      "pgate": begin
        sp_pgate = 1'b1;
        step();
        sp_access(1'b1, 1);
      end
      "collision": begin
        rf_re    = 1'b1;
        rf_raddr = AddrW'(5);
        rf_we    = 1'b1;
        rf_waddr = AddrW'(5);
      end
      "reset": begin
        rst_n = 1'b0;
        step();
        sp_access(1'b0, 1);
      end
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase
    $display("VIOLATION DRIVEN %s at %0t", scenario, $time);

    repeat (5) step();
    $fatal(1, "NEGATIVE NOT CAUGHT %s", scenario);
  end

endmodule
