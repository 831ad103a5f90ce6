// =============================================================================
// tb_ram_backdoor_check.sv : backdoor read and flip of both RAM wrappers
// =============================================================================

module tb_ram_backdoor_check #(
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned WIDTH  = 40,
    parameter int unsigned ROUNDS = 400,
    parameter int unsigned STREAM = 1
) (
    input  logic clk_i,
    output logic done_o
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // ===========================================================================
  // Devices under test
  // ===========================================================================
  logic              rst_n;
  logic              sp_req;
  logic              sp_we;
  logic [ADDR_W-1:0] sp_addr;
  logic [ WIDTH-1:0] sp_wdata;
  logic              sp_rvalid;
  logic [ WIDTH-1:0] sp_rdata;
  logic              rf_re;
  logic [ADDR_W-1:0] rf_raddr;
  logic              rf_we;
  logic [ADDR_W-1:0] rf_waddr;
  logic [ WIDTH-1:0] rf_wdata;
  logic              rf_rvalid;
  logic [ WIDTH-1:0] rf_rdata;

  blr_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_sp (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .req_i   (sp_req),
      .we_i    (sp_we),
      .addr_i  (sp_addr),
      .wdata_i (sp_wdata),
      .rvalid_o(sp_rvalid),
      .rdata_o (sp_rdata),
      .sleep_i (1'b0),
      .pgate_i (1'b0)
  );

  blr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_rf (
      .clk_i   (clk_i),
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
  // Reference rows
  // ===========================================================================
  logic [WIDTH-1:0] sp_shadow[DEPTH];
  logic [WIDTH-1:0] rf_shadow[DEPTH];

  function automatic logic [WIDTH-1:0] random_value();
    logic [WIDTH-1:0] value;
    logic [     31:0] word;
    word = '0;
    for (int unsigned position = 0; position < WIDTH; position++) begin
      if (position % 32 == 0) word = $urandom();
      value[position] = word[position%32];
    end
    return value;
  endfunction

  task automatic idle_inputs();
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

  task automatic next_cycle();
    @(posedge clk_i);
    #1;
  endtask

  // Port writes of every row
  task automatic fill_rows();
    for (int unsigned row = 0; row < DEPTH; row++) begin
      sp_shadow[row] = random_value();
      rf_shadow[row] = random_value();
      sp_req         = 1'b1;
      sp_we          = 1'b1;
      sp_addr        = ADDR_W'(row);
      sp_wdata       = sp_shadow[row];
      rf_we          = 1'b1;
      rf_waddr       = ADDR_W'(row);
      rf_wdata       = rf_shadow[row];
      next_cycle();
    end
    idle_inputs();
    next_cycle();
  endtask

  // Port read of one row in each wrapper
  task automatic port_read(input int unsigned row, output logic [WIDTH-1:0] sp_value,
                           output logic [WIDTH-1:0] rf_value);
    sp_req   = 1'b1;
    sp_addr  = ADDR_W'(row);
    rf_re    = 1'b1;
    rf_raddr = ADDR_W'(row);
    next_cycle();
    idle_inputs();
    next_cycle();
    if (sp_rvalid !== 1'b1 || rf_rvalid !== 1'b1) $fatal(1, "%m: row %0d read not valid", row);
    sp_value = sp_rdata;
    rf_value = rf_rdata;
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  initial begin : stimulus
    int unsigned      seed;
    int unsigned      row;
    int unsigned      position;
    int unsigned      flips;
    int unsigned      reads;
    logic [WIDTH-1:0] sp_value;
    logic [WIDTH-1:0] rf_value;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 1000 + STREAM));
    done_o = 1'b0;
    flips  = 0;
    reads  = 0;

    rst_n = 1'b0;
    idle_inputs();
    repeat (3) next_cycle();
    rst_n = 1'b1;
    next_cycle();
    fill_rows();

    // Backdoor read against port writes
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (u_sp.g_flop.backdoor_read(index) !== sp_shadow[index])
        $fatal(1, "%m: single-port backdoor row %0d reads %h, written %h", index,
               u_sp.g_flop.backdoor_read(index), sp_shadow[index]);
      if (u_rf.g_flop.backdoor_read(index) !== rf_shadow[index])
        $fatal(1, "%m: 1R1W backdoor row %0d reads %h, written %h", index,
               u_rf.g_flop.backdoor_read(index), rf_shadow[index]);
      reads++;
    end

    // Flips seen by port reads and backdoor reads
    repeat (ROUNDS) begin
      row      = $urandom_range(DEPTH - 1);
      position = $urandom_range(WIDTH - 1);
      u_sp.g_flop.backdoor_flip(row, position);
      sp_shadow[row][position] = ~sp_shadow[row][position];
      position = $urandom_range(WIDTH - 1);
      u_rf.g_flop.backdoor_flip(row, position);
      rf_shadow[row][position] = ~rf_shadow[row][position];
      if ($urandom_range(3) == 0) begin
        position = $urandom_range(WIDTH - 1);
        u_sp.g_flop.backdoor_flip(row, position);
        sp_shadow[row][position] = ~sp_shadow[row][position];
      end
      flips++;

      port_read(row, sp_value, rf_value);
      if (sp_value !== sp_shadow[row])
        $fatal(1, "%m: single-port row %0d reads %h after flips, expected %h", row, sp_value,
               sp_shadow[row]);
      if (rf_value !== rf_shadow[row])
        $fatal(1, "%m: 1R1W row %0d reads %h after flips, expected %h", row, rf_value,
               rf_shadow[row]);
      if (u_sp.g_flop.backdoor_read(row) !== sp_shadow[row] ||
          u_rf.g_flop.backdoor_read(row) !== rf_shadow[row])
        $fatal(1, "%m: backdoor row %0d differs from the port read", row);
      reads++;

      // A port write replaces a flipped row
      if ($urandom_range(4) == 0) begin
        sp_shadow[row] = random_value();
        sp_req         = 1'b1;
        sp_we          = 1'b1;
        sp_addr        = ADDR_W'(row);
        sp_wdata       = sp_shadow[row];
        next_cycle();
        idle_inputs();
        next_cycle();
        if (u_sp.g_flop.backdoor_read(row) !== sp_shadow[row])
          $fatal(1, "%m: single-port row %0d not replaced by the port write", row);
      end
    end

    $display("%m: %0dx%0d %0d flips and %0d row reads checked", DEPTH, WIDTH, flips, reads);
    done_o = 1'b1;
  end

endmodule
