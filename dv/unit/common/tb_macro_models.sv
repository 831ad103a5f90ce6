// =============================================================================
// tb_macro_models.sv : behavioural models of the ASAP7 RAM macros
// =============================================================================

// The platform ships no usable simulation models, so these follow the pin
// timing in the liberty files: the address is taken at the clock edge and
// read data appears after it. Read data is scrambled in every cycle without
// a read, so a wrapper that samples it late or early reads garbage.

module tb_sp_macro_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  function automatic logic [WIDTH-1:0] scramble();
    logic [WIDTH-1:0] value;
    for (int unsigned position = 0; position < WIDTH; position++) value[position] = 1'($urandom());
    return value;
  endfunction

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : scramble();
  end

endmodule

module tb_rf_macro_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     rclk,
    input  logic                     wclk,
    input  logic                     ren_in,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    output logic [        WIDTH-1:0] rdata_out,
    input  logic                     wen_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [        WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  function automatic logic [WIDTH-1:0] scramble();
    logic [WIDTH-1:0] value;
    for (int unsigned position = 0; position < WIDTH; position++) value[position] = 1'($urandom());
    return value;
  endfunction

  always @(posedge wclk) begin
    if (wen_in) begin
      if (wmask_in !== '1) $fatal(1, "%m: write mask %h is not all ones", wmask_in);
      mem[waddr_in] <= wdata_in;
    end
  end

  always @(posedge rclk) begin
    if (ren_in && wen_in && raddr_in == waddr_in) $fatal(1, "%m: read and write of one row");
    rdata_out <= ren_in ? mem[raddr_in] : scramble();
  end

endmodule

module fakeram7_64x21 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [20:0] wd_in,
    output logic [20:0] rd_out
);
  tb_sp_macro_model #(
      .DEPTH(64),
      .WIDTH(21)
  ) u_model (
      .*
  );
endmodule

module fakeram7_64x25 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [24:0] wd_in,
    output logic [24:0] rd_out
);
  tb_sp_macro_model #(
      .DEPTH(64),
      .WIDTH(25)
  ) u_model (
      .*
  );
endmodule

module fakeram7_64x28 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [27:0] wd_in,
    output logic [27:0] rd_out
);
  tb_sp_macro_model #(
      .DEPTH(64),
      .WIDTH(28)
  ) u_model (
      .*
  );
endmodule

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  tb_sp_macro_model #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_model (
      .*
  );
endmodule

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);
  tb_sp_macro_model #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_model (
      .*
  );
endmodule

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);
  tb_sp_macro_model #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_model (
      .*
  );
endmodule

module fakeram7_256x34 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [33:0] wd_in,
    output logic [33:0] rd_out
);
  tb_sp_macro_model #(
      .DEPTH(256),
      .WIDTH(34)
  ) u_model (
      .*
  );
endmodule

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  tb_sp_macro_model #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_model (
      .*
  );
endmodule

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);
  tb_sp_macro_model #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_model (
      .*
  );
endmodule

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);
  tb_rf_macro_model #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_model (
      .*
  );
endmodule

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);
  tb_rf_macro_model #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_model (
      .*
  );
endmodule

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);
  tb_rf_macro_model #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_model (
      .*
  );
endmodule
