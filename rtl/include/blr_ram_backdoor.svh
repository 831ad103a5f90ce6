// =============================================================================
// blr_ram_backdoor.svh : test-only backdoor of the RAM wrappers
// =============================================================================

`ifndef BLR_RAM_BACKDOOR_SVH
`define BLR_RAM_BACKDOOR_SVH

// Flop model. A testbench calls these by hierarchical reference, and a flip
// changes the array at once, between clock edges.
`define BLR_RAM_BACKDOOR(mem, depth, width) \
  function automatic void backdoor_flip(input int unsigned row_index, \
                                        input int unsigned bit_index); \
    if (row_index >= depth || bit_index >= width) begin \
      $fatal(1, "%m: backdoor_flip row %0d bit %0d outside %0dx%0d", row_index, bit_index, \
             depth, width); \
    end \
    mem[row_index][bit_index] = ~mem[row_index][bit_index]; \
  endfunction \
 \
  function automatic logic [width-1:0] backdoor_read(input int unsigned row_index); \
    if (row_index >= depth) begin \
      $fatal(1, "%m: backdoor_read row %0d outside %0d rows", row_index, depth); \
    end \
    return mem[row_index]; \
  endfunction

// Macro view. It has no backdoor, so a call stops the test instead of
// leaving the array unchanged.
`define BLR_RAM_BACKDOOR_STUB(width) \
  function automatic void backdoor_flip(input int unsigned row_index, \
                                        input int unsigned bit_index); \
    $fatal(1, "%m: backdoor_flip(%0d, %0d) needs the flop model", row_index, bit_index); \
  endfunction \
 \
  function automatic logic [width-1:0] backdoor_read(input int unsigned row_index); \
    $fatal(1, "%m: backdoor_read(%0d) needs the flop model", row_index); \
    return '0; \
  endfunction

`endif
