// =============================================================================
// blr_data_bank_queue.sv : in-order bank command queue, several pushes
// =============================================================================

`include "blr_assert.svh"

module blr_data_bank_queue
  import blr_pkg::*;
#(
    parameter  int unsigned DEPTH   = 8,
    parameter  int unsigned PUSHES  = 3,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic      [ PUSHES-1:0] push_i,
    input  bank_cmd_t [ PUSHES-1:0] push_cmd_i,
    output logic                    head_valid_o,
    output bank_cmd_t               head_o,
    input  logic                    pop_i,
    output logic      [COUNT_W-1:0] count_o
);

  localparam int unsigned PtrW = $clog2(DEPTH);

  if (DEPTH < 2 || (1 << PtrW) != DEPTH) begin : g_bad_depth
    $error("blr_data_bank_queue: DEPTH must be a power of two");
  end

  typedef logic [PtrW-1:0] pointer_t;

  // ===========================================================================
  // Push slots
  // ===========================================================================
  // Pushes of one cycle take consecutive slots in port order
  pointer_t               write_ptr_q;
  pointer_t               read_ptr_q;
  logic     [COUNT_W-1:0] count_q;

  pointer_t [ PUSHES-1:0] push_slot;
  logic     [COUNT_W-1:0] push_count;

  always_comb begin
    push_count = '0;
    for (int unsigned port = 0; port < PUSHES; port++) begin
      push_slot[port] = write_ptr_q + pointer_t'(push_count);
      push_count      = push_count + COUNT_W'(push_i[port]);
    end
  end

  // ===========================================================================
  // Pointers and count
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + pointer_t'(push_count);
      read_ptr_q  <= read_ptr_q + pointer_t'(pop_i);
      count_q     <= count_q + push_count - COUNT_W'(pop_i);
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================
  bank_cmd_t [DEPTH-1:0] slot_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < PUSHES; port++) begin
      if (push_i[port]) begin
        slot_q[push_slot[port]] <= push_cmd_i[port];
      end
    end
  end

  // ===========================================================================
  // Head register
  // ===========================================================================
  // The head is kept in a register of its own, loaded with the slot that the
  // read pointer will point at next cycle, so the head leaves a flop and not
  // a mux on the read pointer. The data array's buffer read request starts
  // at the head and crosses into the data buffer within the same cycle.
  pointer_t  next_ptr;
  bank_cmd_t head_q;
  bank_cmd_t head_hold;
  bank_cmd_t head_next;
  logic      hold_written;

  assign next_ptr = read_ptr_q + 1'b1;

  always_comb begin
    head_hold    = head_q;
    head_next    = slot_q[next_ptr];
    hold_written = 1'b0;
    for (int unsigned port = 0; port < PUSHES; port++) begin
      if (push_i[port] && push_slot[port] == read_ptr_q) begin
        head_hold    = push_cmd_i[port];
        hold_written = 1'b1;
      end
      if (push_i[port] && push_slot[port] == next_ptr) begin
        head_next = push_cmd_i[port];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_i) begin
      head_q <= head_next;
    end else if (hold_written) begin
      head_q <= head_hold;
    end
  end

  assign head_valid_o = count_q != '0;
  assign head_o       = head_q;
  assign count_o      = count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(PushKnown, push_i)
  `BLR_ASSERT_KNOWN(PopKnown, pop_i)
  `BLR_ASSERT(NoPopWhenEmpty, pop_i |-> count_q != '0)
  `BLR_ASSERT(
      NoOverflow,
      (COUNT_W + 1)'(count_q) + (COUNT_W + 1)'(push_count) <= (COUNT_W + 1)'(DEPTH) + (COUNT_W + 1)'(pop_i))
  `BLR_ASSERT(HeadKnown, head_valid_o |-> !$isunknown(head_o))
  `BLR_ASSERT(HeadIsOldestSlot, head_valid_o |-> head_q == slot_q[read_ptr_q])
  `BLR_COVER(PopIntoPush, pop_i && count_q == COUNT_W'(1) && push_i != '0)
  `BLR_COVER(PushIntoEmpty, count_q == '0 && push_i != '0)
  `BLR_COVER(ThreePushes, push_count == COUNT_W'(PUSHES))
  `BLR_COVER(Full, count_q == COUNT_W'(DEPTH))
  /* verilator lint_on SYNCASYNCNET */

endmodule
