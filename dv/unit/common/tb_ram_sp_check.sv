// =============================================================================
// tb_ram_sp_check.sv : random checker for one blr_ram_sp instance
// =============================================================================

module tb_ram_sp_check #(
    parameter int unsigned DEPTH       = 16,
    parameter int unsigned WIDTH       = 32,
    parameter int unsigned CYCLES      = 20000,
    parameter bit          CHECK_LOSS  = 1'b1,
    parameter bit          FORCE_MACRO = 1'b0,
    parameter int unsigned STREAM      = 1
) (
    input  logic clk_i,
    output logic done_o
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic              rst_n;
  logic              req;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic              rvalid;
  logic [ WIDTH-1:0] rdata;
  logic              sleep;
  logic              pgate;

  blr_ram_sp #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .FORCE_MACRO(FORCE_MACRO)
  ) u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .req_i   (req),
      .we_i    (we),
      .addr_i  (addr),
      .wdata_i (wdata),
      .rvalid_o(rvalid),
      .rdata_o (rdata),
      .sleep_i (sleep),
      .pgate_i (pgate)
  );

  // ===========================================================================
  // Reference state
  // ===========================================================================
  typedef struct {
    int unsigned      due;
    logic [WIDTH-1:0] value;
    bit               known;
    bit               lost;
  } read_t;

  logic            [WIDTH-1:0] shadow        [DEPTH];
  bit                          known         [DEPTH];
  bit                          lost          [DEPTH];
  read_t                       pending       [    $];
  int unsigned                 recent        [    $];

  int unsigned                 cycle;
  logic            [WIDTH-1:0] held_value;
  bit                          held_known;
  int unsigned                 held_checks;
  int unsigned                 checked_reads;
  int unsigned                 lost_reads;
  int unsigned                 lost_differs;
  longint unsigned             model_reads;
  longint unsigned             model_writes;
  int unsigned                 resets;
  int unsigned                 gates;
  int unsigned                 sleeps;
  int unsigned                 wake_accesses;
  bit              [      3:0] sleep_history;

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

  // Reads favour recently written rows, so that large arrays see hits
  function automatic int unsigned read_row();
    if (recent.size() != 0 && $urandom_range(9) < 6) begin
      return recent[$urandom_range(recent.size()-1)];
    end
    return $urandom_range(DEPTH - 1);
  endfunction

  function automatic void note_write(input int unsigned row);
    recent.push_back(row);
    if (recent.size() > 64) void'(recent.pop_front());
  endfunction

  task automatic idle_inputs();
    req   = 1'b0;
    we    = 1'b0;
    addr  = '0;
    wdata = '0;
  endtask

  // Outputs seen after the edge that ends cycle number `cycle`
  task automatic check_outputs();
    if (pending.size() != 0 && pending[0].due == cycle) begin
      read_t expected;
      expected = pending.pop_front();
      if (rvalid !== 1'b1) $fatal(1, "%m: cycle %0d read data not valid", cycle);
      if (expected.known) begin
        if (rdata !== expected.value)
          $fatal(1, "%m: cycle %0d read %h, expected %h", cycle, rdata, expected.value);
        checked_reads++;
      end else if (expected.lost) begin
        lost_reads++;
        if (rdata !== expected.value) lost_differs++;
      end
      held_value = rdata;
      held_known = expected.known;
    end else begin
      if (rvalid !== 1'b0) $fatal(1, "%m: cycle %0d read valid without a read", cycle);
      // Read data holds until the next read returns
      if (held_known) begin
        if (rdata !== held_value)
          $fatal(1, "%m: cycle %0d read data changed to %h without a read", cycle, rdata);
        held_checks++;
      end
    end
    if (u_dut.access_count != model_reads + model_writes ||
        u_dut.read_count != model_reads || u_dut.write_count != model_writes)
      $fatal(
          1,
          "%m: cycle %0d counters %0d/%0d/%0d, expected %0d/%0d",
          cycle,
          u_dut.access_count,
          u_dut.read_count,
          u_dut.write_count,
          model_reads,
          model_writes
      );
  endtask

  task automatic next_cycle();
    @(posedge clk_i);
    #1;
    cycle++;
    check_outputs();
  endtask

  // Reset arrives and leaves away from the clock edge, with reads in flight
  task automatic reset_in_traffic();
    int unsigned length;
    idle_inputs();
    sleep = 1'b0;
    pgate = 1'b0;
    rst_n = 1'b0;
    #1;
    if (rvalid !== 1'b0) $fatal(1, "%m: read valid stays high in reset");
    pending.delete();
    model_reads  = 0;
    model_writes = 0;
    length       = 2 + $urandom_range(3);
    repeat (length) begin
      next_cycle();
      if (rvalid !== 1'b0) $fatal(1, "%m: read valid in reset");
    end
    #2;
    rst_n = 1'b1;
    sleep_history = '0;
    resets++;
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  initial begin : stimulus
    int unsigned seed;
    int unsigned row;
    int unsigned power_left;
    bit          sleeping;
    bit          gating;
    bit          access;
    int unsigned reset_at   [3];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 1000 + STREAM));

    done_o        = 1'b0;
    cycle         = 0;
    checked_reads = 0;
    held_known    = 1'b0;
    held_checks   = 0;
    lost_reads    = 0;
    lost_differs  = 0;
    model_reads   = 0;
    model_writes  = 0;
    resets        = 0;
    gates         = 0;
    sleeps        = 0;
    wake_accesses = 0;
    sleep_history = '0;
    power_left    = 0;
    sleeping      = 1'b0;
    gating        = 1'b0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      known[index] = 1'b0;
      lost[index]  = 1'b0;
    end
    reset_at[0] = CYCLES / 4;
    reset_at[1] = CYCLES / 2 + $urandom_range(100);
    reset_at[2] = (3 * CYCLES) / 4 + $urandom_range(100);

    rst_n = 1'b0;
    sleep = 1'b0;
    pgate = 1'b0;
    idle_inputs();
    repeat (3) next_cycle();
    rst_n = 1'b1;

    while (cycle < CYCLES) begin
      next_cycle();

      if (cycle == reset_at[0] || cycle == reset_at[1] || cycle == reset_at[2]) begin
        reset_in_traffic();
        sleeping   = 1'b0;
        gating     = 1'b0;
        power_left = 0;
        // Access in the first cycle after reset
        req        = 1'b1;
        we         = 1'b0;
        row        = $urandom_range(DEPTH - 1);
        addr       = ADDR_W'(row);
        wdata      = '0;
        pending.push_back('{cycle + 2, shadow[row], known[row], 1'b0});
        model_reads++;
        continue;
      end

      // Power episodes
      if (power_left != 0) begin
        power_left--;
        if (power_left == 0) begin
          sleeping = 1'b0;
          gating   = 1'b0;
        end
      end else if (pending.size() == 0 && $urandom_range(199) == 0) begin
        sleeping   = 1'b1;
        power_left = 1 + $urandom_range(12);
        sleeps++;
      end else if (pending.size() == 0 && ($urandom_range(
              1999
          ) == 0 || (gates == 0 && cycle > CYCLES / 3))) begin
        gating     = 1'b1;
        power_left = 1 + $urandom_range(6);
        gates++;
        for (int unsigned index = 0; index < DEPTH; index++) begin
          if (known[index]) lost[index] = 1'b1;
          known[index] = 1'b0;
        end
      end
      sleep = sleeping;
      pgate = gating;
      sleep_history = {sleep_history[2:0], sleeping};

      // Access when the array is awake
      access = sleep_history[2:0] == '0 && !gating && $urandom_range(9) < 7;
      idle_inputs();
      if (access) begin
        we   = $urandom_range(1);
        row  = we ? $urandom_range(DEPTH - 1) : read_row();
        req  = 1'b1;
        addr = ADDR_W'(row);
        if (we) begin
          note_write(row);
          wdata       = random_value();
          shadow[row] = wdata;
          known[row]  = 1'b1;
          lost[row]   = 1'b0;
          model_writes++;
        end else begin
          pending.push_back('{cycle + 2, shadow[row], known[row], lost[row]});
          model_reads++;
        end
        if (sleep_history[3]) wake_accesses++;
      end
    end

    next_cycle();
    idle_inputs();
    sleep = 1'b0;
    pgate = 1'b0;
    repeat (3) next_cycle();
    if (pending.size() != 0) $fatal(1, "%m: %0d reads never returned", pending.size());
    if (held_checks == 0) $fatal(1, "%m: read data hold never checked");
    if (checked_reads < CYCLES / 10) $fatal(1, "%m: only %0d reads checked", checked_reads);
    if (resets != 3 || gates == 0 || wake_accesses == 0)
      $fatal(1, "%m: %0d resets, %0d gates, %0d accesses at wake", resets, gates, wake_accesses);
    if (CHECK_LOSS && (lost_reads == 0 || lost_differs == 0))
      $fatal(
          1, "%m: gating kept the contents (%0d of %0d lost reads differ)", lost_differs, lost_reads
      );
    $display("%m: %0dx%0d %0d reads checked, %0d of %0d lost reads differ, %0d sleeps, %0d gates",
             DEPTH, WIDTH, checked_reads, lost_differs, lost_reads, sleeps, gates);
    done_o = 1'b1;
  end

endmodule
