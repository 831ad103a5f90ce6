// =============================================================================
// tb_dbuf.sv : data buffer unit test
// =============================================================================

module tb_dbuf;

  import blr_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned RandomCycles = 20000;
  localparam int unsigned DrainLimit = 200;
  localparam int unsigned HeldRounds = 64;
  localparam int unsigned Ports = 3;
  localparam int unsigned Clears = 2;
  localparam int unsigned Parities = 2;
  localparam int unsigned DoneLimit = 16;

  // Port timing (Bolster-LLC Snoop Engine, Data Array and Data Buffer,
  // section 4.3): a waiting write port is served within three cycles, DAT
  // ready is low for at most two cycles in a row, and the DAT done pulse
  // comes two to six cycles after the handshake
  localparam int unsigned ServeBound = 3;
  localparam int unsigned ReadyLowMax = 2;
  localparam int unsigned DoneMin = 2;
  localparam int unsigned DoneMax = 6;

  // Port numbers of both directions
  localparam int unsigned PortDat = 0;
  localparam int unsigned PortArray = 1;
  localparam int unsigned PortMem = 2;
  localparam int unsigned PortEgress = 0;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  id_pulse_t     [   Clears-1:0] clear;
  logic          [    Ports-1:0] wr_valid;
  dbuf_wr_t      [    Ports-1:0] wr;
  logic          [    Ports-1:0] wr_ready;
  dbuf_wr_done_t                 dat_done;
  logic          [    Ports-1:0] rd_valid;
  logic          [    Ports-1:0] [HOME_ID_W-1:0] rd_id;
  logic          [    Ports-1:0] rd_ready;
  logic          [    Ports-1:0] rd_data_valid;
  logic          [    Ports-1:0] [GRANULES-1:0] rd_poison;
  logic          [    Ports-1:0] [LINE_W-1:0] rd_data;

  blr_dbuf #(
      .CLEARS(Clears)
  ) u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .clear_i               (clear),
      .dat_wr_valid_i        (wr_valid[PortDat]),
      .dat_wr_i              (wr[PortDat]),
      .dat_wr_ready_o        (wr_ready[PortDat]),
      .dat_wr_done_o         (dat_done),
      .array_wr_valid_i      (wr_valid[PortArray]),
      .array_wr_i            (wr[PortArray]),
      .array_wr_ready_o      (wr_ready[PortArray]),
      .mem_wr_valid_i        (wr_valid[PortMem]),
      .mem_wr_i              (wr[PortMem]),
      .mem_wr_ready_o        (wr_ready[PortMem]),
      .egress_rd_valid_i     (rd_valid[PortEgress]),
      .egress_rd_id_i        (rd_id[PortEgress]),
      .egress_rd_ready_o     (rd_ready[PortEgress]),
      .egress_rd_data_valid_o(rd_data_valid[PortEgress]),
      .egress_rd_poison_o    (rd_poison[PortEgress]),
      .egress_rd_data_o      (rd_data[PortEgress]),
      .array_rd_valid_i      (rd_valid[PortArray]),
      .array_rd_id_i         (rd_id[PortArray]),
      .array_rd_ready_o      (rd_ready[PortArray]),
      .array_rd_data_valid_o (rd_data_valid[PortArray]),
      .array_rd_poison_o     (rd_poison[PortArray]),
      .array_rd_data_o       (rd_data[PortArray]),
      .mem_rd_valid_i        (rd_valid[PortMem]),
      .mem_rd_id_i           (rd_id[PortMem]),
      .mem_rd_ready_o        (rd_ready[PortMem]),
      .mem_rd_data_valid_o   (rd_data_valid[PortMem]),
      .mem_rd_poison_o       (rd_poison[PortMem]),
      .mem_rd_data_o         (rd_data[PortMem])
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // Each line has a write region with its byte mask and a fill region with
  // its snoop flag (section 4.1). A line may be read once its fill region
  // has been written, since the RAM is not reset.
  typedef struct packed {
    logic [LINE_W-1:0]   data;
    logic [GRANULES-1:0] poison;
  } line_t;

  line_t                 write_region[HOME_IDS];
  logic [LINE_BYTES-1:0] write_mask  [HOME_IDS];
  line_t                 fill_region [HOME_IDS];
  logic                  snoop_flag  [HOME_IDS];
  logic                  fill_known  [HOME_IDS];
  logic                  flit_taken  [HOME_IDS];

  // Read data due in later cycles, by cycle, and DAT writes waiting for
  // their done pulse, in handshake order. A DAT write enters the model at
  // its done pulse, because it reaches the buffer in the cycle before it.
  line_t                 read_due    [Ports][longint unsigned];
  int unsigned           read_id_due [Ports][longint unsigned];
  dbuf_wr_done_t         done_q      [$];
  longint unsigned       done_taken  [$];
  dbuf_wr_t              dat_q       [$];

  longint unsigned cycle;
  int unsigned     errors;
  int unsigned     wait_cycles[Ports];
  int unsigned     ready_low_cycles;
  int unsigned     fills_before[Parities];

  // Stimulus controls
  int unsigned     pool        [$];
  int unsigned     write_percent;
  int unsigned     read_percent;
  int unsigned     clear_percent;
  logic            stimulus_on;
  logic            strict;
  int unsigned     done_latency_min;
  int unsigned     done_latency_max;
  id_pulse_t       directed_clear;
  logic [Ports-1:0] held_read;
  logic [Ports-1:0] wr_taken;
  logic [Ports-1:0] rd_taken;

  // Results
  int unsigned     reads_done;
  int unsigned     writes_done;
  int unsigned     fills_dropped;
  int unsigned     partial_merges;
  int unsigned     reads_held;
  int unsigned     held_reads_served;
  int unsigned     clears_before_dat;

  int          trace_id = -1;
  int unsigned max_errors = 10;

  function automatic void note(int unsigned id, string message);
    if (int'(id) == trace_id) $display("TRACE cycle %0d ID %0d: %s", cycle, id, message);
  endfunction

  function automatic void fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors > max_errors) $fatal(1, "too many errors");
  endfunction

  `include "blr_unit_tb.svh"

  function automatic logic [GRANULES-1:0] random_poison();
    return ($urandom_range(5) == 0) ? GRANULES'($urandom()) : '0;
  endfunction

  function automatic logic [LINE_BYTES-1:0] random_be();
    case ($urandom_range(3))
      0:       return '1;
      1:       return LINE_BYTES'(64'hffff_ffff) << (32 * $urandom_range(1));
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  // Merge by priority (section 4.2): write bytes under the mask, fill bytes
  // elsewhere, and a granule poisoned by any region that supplies a byte of it
  function automatic line_t merged(int unsigned id);
    line_t                result;
    logic [GRAN_W/8-1:0] granule_mask;
    for (int b = 0; b < LINE_BYTES; b++)
      result.data[b*8+:8] = write_mask[id][b] ? write_region[id].data[b*8+:8] :
                                                fill_region[id].data[b*8+:8];
    for (int g = 0; g < GRANULES; g++) begin
      granule_mask     = write_mask[id][g*GRAN_W/8+:GRAN_W/8];
      result.poison[g] = (granule_mask != '0 && write_region[id].poison[g]) ||
                         (granule_mask != '1 && fill_region[id].poison[g]);
    end
    return result;
  endfunction

  function automatic logic readable(int unsigned id);
    return fill_known[id] || write_mask[id] == '1;
  endfunction

  function automatic int unsigned parity(int unsigned id);
    return id % Parities;
  endfunction

  // ===========================================================================
  // Drivers
  // ===========================================================================
  function automatic dbuf_wr_t new_write(int unsigned port, int unsigned id);
    dbuf_wr_t write;
    write.id     = HOME_ID_W'(id);
    write.poison = random_poison();
    write.data   = random_line();
    write.be     = '1;
    case (port)
      PortDat: begin
        if (!flit_taken[id] && $urandom_range(1) == 0) begin
          write.src = FILL_WRITE;
          write.be  = random_be();
        end else begin
          write.src = FILL_SNOOP;
        end
      end
      PortArray: write.src = FILL_ARRAY;
      default:   write.src = FILL_MEM;
    endcase
    return write;
  endfunction

  // A line with a FILL_WRITE on the DAT port, taken or waiting, gets no
  // second one before a clear that acts after it. A line is cleared only
  // when no access to it waits on a port. DAT writes still in the buffer's
  // DAT-in stage may be pending, and land after the clear.
  function automatic logic write_pending(int unsigned id);
    return wr_valid[PortDat] && wr[PortDat].src == FILL_WRITE && int'(wr[PortDat].id) == id;
  endfunction

  // Array and memory data of one line are never both on their way, since
  // they have the same priority and their order would decide the line
  function automatic logic fill_pending(int unsigned id);
    return (wr_valid[PortArray] && int'(wr[PortArray].id) == id) ||
           (wr_valid[PortMem] && int'(wr[PortMem].id) == id);
  endfunction

  function automatic logic access_pending(int unsigned id);
    for (int p = 0; p < Ports; p++) begin
      if (wr_valid[p] && int'(wr[p].id) == id) return 1'b1;
      if (rd_valid[p] && int'(rd_id[p]) == id) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic dat_pending(int unsigned id, logic only_fill_write);
    foreach (dat_q[n])
      if (int'(dat_q[n].id) == id && (!only_fill_write || dat_q[n].src == FILL_WRITE)) return 1'b1;
    return 1'b0;
  endfunction

  task automatic drive_inputs();
    int unsigned id;

    wr_valid &= ~wr_taken;
    rd_valid &= ~rd_taken;
    wr_taken = '0;
    rd_taken = '0;

    for (int k = 0; k < Clears; k++) clear[k] = '0;
    clear[0]       = directed_clear;
    directed_clear = '0;
    if (!stimulus_on) return;

    // Clears, never of a line with a read or write waiting
    for (int k = 0; k < Clears; k++) begin
      if ($urandom_range(99) < clear_percent) begin
        id = pool[$urandom_range(pool.size() - 1)];
        if (!access_pending(id) && !(k == 1 && clear[0].valid && int'(clear[0].id) == id))
          clear[k] = '{valid: 1'b1, id: HOME_ID_W'(id)};
      end
    end

    // New writes and reads on idle ports, held until taken
    for (int p = 0; p < Ports; p++) begin
      if (!wr_valid[p] && $urandom_range(99) < write_percent) begin
        id = pool[$urandom_range(pool.size() - 1)];
        if (!(p == PortDat && write_pending(id)) && !(p != PortDat && fill_pending(id)) &&
            !cleared_now(id)) begin
          wr_valid[p] = 1'b1;
          wr[p]       = new_write(p, id);
        end
      end
      if (!rd_valid[p] && $urandom_range(99) < read_percent) begin
        id = pool[$urandom_range(pool.size() - 1)];
        if (readable(id) && !cleared_now(id)) begin
          rd_valid[p] = 1'b1;
          rd_id[p]    = HOME_ID_W'(id);
        end
      end
    end
  endtask

  function automatic logic cleared_now(int unsigned id);
    for (int k = 0; k < Clears; k++) if (clear[k].valid && int'(clear[k].id) == id) return 1'b1;
    return 1'b0;
  endfunction

  // ===========================================================================
  // Checks and model update
  // ===========================================================================
  task automatic check_outputs();
    line_t           expected;
    longint unsigned latency;
    int unsigned     id;

    // Read data exactly two cycles after the handshake (section 4.3)
    for (int p = 0; p < Ports; p++) begin
      if (read_due[p].exists(cycle)) begin
        expected = read_due[p][cycle];
        id       = read_id_due[p][cycle];
        read_due[p].delete(cycle);
        read_id_due[p].delete(cycle);
        if (!rd_data_valid[p]) begin
          fail($sformatf("read port %0d: no data in its cycle", p));
        end else begin
          if (rd_poison[p] !== expected.poison)
            fail($sformatf("read port %0d ID %0d: poison %b, expected %b", p, id, rd_poison[p],
                           expected.poison));
          for (int g = 0; g < GRANULES; g++)
            if (rd_data[p][g*GRAN_W+:GRAN_W] !== expected.data[g*GRAN_W+:GRAN_W])
              fail($sformatf("read port %0d ID %0d granule %0d: %h, expected %h", p, id, g,
                             rd_data[p][g*GRAN_W+:GRAN_W], expected.data[g*GRAN_W+:GRAN_W]));
        end
      end else if (rd_data_valid[p]) begin
        fail($sformatf("read port %0d: data with no read outstanding", p));
      end
    end

    // DAT done pulses in handshake order, each two to six cycles after its
    // handshake (checked with +strict=1). The write reached the buffer in
    // the previous cycle, when its bank's fill region took no other write.
    if (dat_done.valid) begin
      if (done_q.size() == 0) begin
        fail("DAT done pulse with no DAT write taken");
      end else begin
        latency = cycle - done_taken[0];
        if (dat_done.id != done_q[0].id || dat_done.src != done_q[0].src)
          fail($sformatf("DAT done for ID %0d %s, expected ID %0d %s", dat_done.id, dat_done.src.name(),
                         done_q[0].id, done_q[0].src.name()));
        if (strict && (latency < DoneMin || latency > DoneMax))
          fail($sformatf("DAT done for ID %0d %0d cycles after the handshake, expected %0d to %0d",
                         dat_done.id, latency, DoneMin, DoneMax));
        if (strict && dat_q[0].src == FILL_SNOOP && fills_before[parity(int'(dat_q[0].id))] != 0)
          fail($sformatf("DAT snoop data for ID %0d written beside another fill of bank %0d",
                         dat_q[0].id, parity(int'(dat_q[0].id))));
        if (latency < done_latency_min) done_latency_min = latency;
        if (latency > done_latency_max) done_latency_max = latency;
        apply_write(PortDat, dat_q[0]);
        void'(done_q.pop_front());
        void'(done_taken.pop_front());
        void'(dat_q.pop_front());
      end
    end
    if (done_q.size() > 0 && cycle - done_taken[0] > DoneLimit)
      $fatal(1, "DAT write for ID %0d has had no done pulse for %0d cycles", done_q[0].id, DoneLimit);
  endtask

  task automatic take_handshakes();
    logic        [Ports-1:0] read_taken;
    logic        [Ports-1:0] write_taken;
    int unsigned             reads_per_bank[Parities];
    int unsigned             fills_per_bank[Parities];
    int unsigned             id;

    read_taken  = rd_valid & rd_ready;
    write_taken = wr_valid & wr_ready;
    foreach (reads_per_bank[b]) begin
      reads_per_bank[b] = 0;
      fills_per_bank[b] = 0;
    end

    // DAT ready low for at most two cycles in a row, with +strict=1
    if (!wr_ready[PortDat]) begin
      if (strict && ++ready_low_cycles > ReadyLowMax)
        fail($sformatf("DAT ready low for %0d cycles", ready_low_cycles));
    end else begin
      ready_low_cycles = 0;
    end

    // Write service bound, and one array or memory fill per bank and cycle
    // (with +strict=1). The DAT port feeds the stage, not a bank.
    for (int p = 0; p < Ports; p++) begin
      if (wr_valid[p] && !write_taken[p]) begin
        if (++wait_cycles[p] >= ServeBound)
          fail($sformatf("write port %0d has waited %0d cycles", p, wait_cycles[p]));
      end else begin
        wait_cycles[p] = 0;
      end
      if (write_taken[p] && p != PortDat) fills_per_bank[parity(int'(wr[p].id))]++;
      if (read_taken[p]) reads_per_bank[parity(int'(rd_id[p]))]++;
    end
    for (int b = 0; b < Parities; b++) begin
      if (strict && fills_per_bank[b] > 1) fail($sformatf("bank %0d took %0d fills in one cycle", b, fills_per_bank[b]));
      if (reads_per_bank[b] > 1) fail($sformatf("bank %0d took %0d reads in one cycle", b, reads_per_bank[b]));
      fills_before[b] = fills_per_bank[b];
    end

    // Reads: a read waits while an array or memory write to its line is
    // requested and while a DAT write to it awaits its done pulse (checked
    // with +strict=1), and sees every write taken in an earlier cycle
    for (int p = 0; p < Ports; p++) begin
      if (!rd_valid[p]) continue;
      id = int'(rd_id[p]);
      if (write_requested(id, write_taken)) reads_held++;
      if (strict && read_taken[p] && write_requested(id, wr_valid & ~(Ports'(1) << PortDat)))
        fail($sformatf("read port %0d took ID %0d beside a fill of it", p, id));
      if (strict && read_taken[p] && dat_pending(id, 1'b0))
        fail($sformatf("read port %0d took ID %0d before the done pulse of a DAT write to it", p, id));
      if (read_taken[p]) begin
        note(id, $sformatf("read on port %0d, mask %h", p, write_mask[id]));
        read_due[p][cycle+2]    = merged(id);
        read_id_due[p][cycle+2] = id;
        if (write_mask[id] != '0 && write_mask[id] != '1) partial_merges++;
        reads_done++;
      end
    end

    // Clears, then the writes of this cycle (section 4.2)
    // A FILL_WRITE still in the DAT-in stage lands after the clear
    for (int k = 0; k < Clears; k++) begin
      if (clear[k].valid) begin
        note(clear[k].id, "clear");
        if (dat_pending(clear[k].id, 1'b0)) clears_before_dat++;
        write_mask[clear[k].id] = '0;
        snoop_flag[clear[k].id] = 1'b0;
        flit_taken[clear[k].id] = dat_pending(clear[k].id, 1'b1);
      end
    end
    for (int p = 0; p < Ports; p++) begin
      if (!write_taken[p]) continue;
      id = int'(wr[p].id);
      note(id, $sformatf("write on port %0d, %s, be %h, data %h", p, wr[p].src.name(), wr[p].be, wr[p].data[63:0]));
      if (p == PortDat) begin
        if (wr[p].src == FILL_WRITE) flit_taken[id] = 1'b1;
        done_q.push_back('{valid: 1'b1, id: wr[p].id, src: wr[p].src});
        done_taken.push_back(cycle);
        dat_q.push_back(wr[p]);
      end else begin
        apply_write(p, wr[p]);
      end
      writes_done++;
    end

    // Taken requests leave their ports after the edge
    for (int p = 0; p < Ports; p++) begin
      if (read_taken[p] && held_read[p]) held_reads_served++;
      if (read_taken[p]) held_read[p] = 1'b0;
    end
    wr_taken = write_taken;
    rd_taken = read_taken;
  endtask

  // Write and fill regions (section 4.2)
  function automatic void apply_write(int unsigned port, dbuf_wr_t write);
    int unsigned id = int'(write.id);
    note(id, $sformatf("%s from port %0d lands", write.src.name(), port));
    case (write.src)
      FILL_WRITE: begin
        write_region[id] = '{data: write.data, poison: write.poison};
        write_mask[id]   = write.be;
      end
      FILL_SNOOP: begin
        fill_region[id] = '{data: write.data, poison: write.poison};
        snoop_flag[id]  = 1'b1;
        fill_known[id]  = 1'b1;
      end
      default: begin
        if (snoop_flag[id]) begin
          fills_dropped++;
        end else begin
          fill_region[id] = '{data: write.data, poison: write.poison};
          fill_known[id]  = 1'b1;
        end
      end
    endcase
  endfunction

  function automatic logic write_requested(int unsigned id, logic [Ports-1:0] writes);
    for (int p = 0; p < Ports; p++) if (writes[p] && int'(wr[p].id) == id) return 1'b1;
    return 1'b0;
  endfunction

  task automatic step();
    check_outputs();
    drive_inputs();
    #1;
    take_handshakes();
    @(negedge clk);
    cycle++;
  endtask

  function automatic logic idle();
    logic due;
    due = done_q.size() != 0;
    for (int p = 0; p < Ports; p++) if (read_due[p].size() != 0) due = 1'b1;
    return (wr_valid & ~wr_taken) == '0 && (rd_valid & ~rd_taken) == '0 && !due;
  endfunction

  task automatic drain(string phase);
    int unsigned waited;
    stimulus_on = 1'b0;
    waited      = 0;
    while (!idle()) begin
      step();
      if (++waited > DrainLimit) $fatal(1, "%s: work still outstanding after %0d cycles", phase, waited);
    end
    repeat (4) step();
  endtask

  // ===========================================================================
  // Read beside a write to its line
  // ===========================================================================
  // Each read port asks for a line in the same cycle as a write port writes
  // it. The read must wait for that cycle and return the written line.
  task automatic held_round(int unsigned read_port, int unsigned write_port, int unsigned id);
    int unsigned waited;
    wr_valid[write_port] = 1'b1;
    wr_taken[write_port] = 1'b0;
    wr[write_port]       = new_write(write_port, id);
    rd_valid[read_port]  = 1'b1;
    rd_taken[read_port]  = 1'b0;
    rd_id[read_port]     = HOME_ID_W'(id);
    held_read[read_port] = 1'b1;
    waited               = 0;
    while (rd_valid[read_port] && !rd_taken[read_port]) begin
      step();
      if (++waited > DrainLimit) $fatal(1, "held read: read of ID %0d not taken", id);
    end
    drain("held");
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================
  initial begin
    int unsigned seed;
    int unsigned held_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("strict=%d", strict)) strict = 1'b0;
    void'($value$plusargs("trace=%d", trace_id));
    void'($value$plusargs("max_errors=%d", max_errors));
    void'($urandom(seed));

    errors            = 0;
    cycle             = 0;
    reads_done        = 0;
    writes_done       = 0;
    fills_dropped     = 0;
    partial_merges    = 0;
    reads_held        = 0;
    held_reads_served = 0;
    clears_before_dat = 0;
    ready_low_cycles  = 0;
    done_latency_min  = DoneMax + 1;
    foreach (fills_before[b]) fills_before[b] = 0;
    stimulus_on       = 1'b0;
    directed_clear    = '0;
    held_read         = '0;
    done_latency_max  = 0;
    wr_taken          = '0;
    rd_taken          = '0;
    write_percent     = 0;
    read_percent      = 0;
    clear_percent     = 0;
    foreach (wait_cycles[p]) wait_cycles[p] = 0;
    for (int id = 0; id < HOME_IDS; id++) begin
      write_mask[id] = '0;
      snoop_flag[id] = 1'b0;
      fill_known[id] = 1'b0;
      flit_taken[id] = 1'b0;
    end

    rst_n    = 1'b0;
    clear    = '0;
    wr_valid = '0;
    wr       = '0;
    rd_valid = '0;
    rd_id    = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Memory fill of every line
    for (int id = 0; id < HOME_IDS; id++) begin
      wr_valid[PortMem] = 1'b1;
      wr_taken[PortMem] = 1'b0;
      wr[PortMem]       = new_write(PortMem, id);
      while (wr_valid[PortMem] && !wr_taken[PortMem]) step();
    end
    drain("fill");
    $display("fill: %0d lines", HOME_IDS);

    // Random traffic on six lines of both banks, then on every line
    for (int id = 0; id < 6; id++) pool.push_back(id * 19 % HOME_IDS);
    write_percent = 50;
    read_percent  = 50;
    clear_percent = 10;
    stimulus_on   = 1'b1;
    repeat (RandomCycles) step();
    drain("narrow");
    pool.delete();
    for (int id = 0; id < HOME_IDS; id++) pool.push_back(id);
    stimulus_on = 1'b1;
    repeat (RandomCycles) step();
    drain("wide");
    $display("random: %0d reads, %0d writes, %0d fills dropped behind snoop data, %0d partial merges",
             reads_done, writes_done, fills_dropped, partial_merges);
    $display("random: %0d read cycles beside a write to the line, DAT done %0d to %0d cycles after its write",
             reads_held, done_latency_min, done_latency_max);
    $display("random: %0d clears before the done pulse of a DAT write to the line", clears_before_dat);
    if (fills_dropped == 0 || partial_merges == 0 || reads_held == 0 || clears_before_dat == 0)
      fail("the random phase dropped no fill, merged no partial line, held no read or cleared no line ahead of its DAT write");

    // Directed reads beside a write, every pair of ports
    held_before = held_reads_served;
    for (int n = 0; n < HeldRounds; n++) begin
      if (n % 2 == 0) begin
        directed_clear = '{valid: 1'b1, id: HOME_ID_W'(n)};
        step();
      end
      held_round(n % Ports, n / Ports % Ports, n);
    end
    $display("held: %0d directed reads beside a write to their line", held_reads_served - held_before);
    if (held_reads_served - held_before != HeldRounds) fail("a directed held read was not counted");

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
