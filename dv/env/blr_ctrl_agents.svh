// =============================================================================
// blr_ctrl_agents.svh : APB4 requester
// =============================================================================

// Each transfer follows the testbench timing: drive 2 after the rising edge,
// sample 8 after it, one clock period being 10.
class blr_apb_agent;

  virtual blr_slice_if vif;
  int unsigned         slice;
  int unsigned         max_wait = 1;

  function new(virtual blr_slice_if vif, int unsigned slice);
    this.vif   = vif;
    this.slice = slice;
  endfunction

  function void idle();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = '0;
    vif.pwdata  = '0;
    vif.pstrb   = '0;
    vif.pprot   = '0;
  endfunction

  task automatic xfer(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                      output logic [31:0] rdata, output bit err);
    int unsigned waits = 0;
    @(posedge vif.clk_i);
    #2;
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = write;
    vif.paddr   = addr;
    vif.pwdata  = wdata;
    vif.pstrb   = write ? strb : 4'b0000;
    @(posedge vif.clk_i);
    #2;
    vif.penable = 1'b1;
    forever begin
      #6;
      if (vif.pready === 1'b1) break;
      waits++;
      if (waits > 1000) begin
        tb_error($sformatf("apb %0d: no PREADY at 0x%03h", slice, addr));
        break;
      end
      @(posedge vif.clk_i);
      #2;
    end
    if (waits > max_wait)
      tb_error($sformatf("apb %0d: %0d wait states at 0x%03h", slice, waits, addr));
    rdata = vif.prdata;
    err   = vif.pslverr;
    @(posedge vif.clk_i);
    #2;
    idle();
  endtask

  task automatic read(logic [11:0] addr, output logic [31:0] data, input bit expect_err = 0);
    bit err;
    xfer(0, addr, '0, '0, data, err);
    if (err !== expect_err)
      tb_error($sformatf("apb %0d: read 0x%03h PSLVERR %0b, expected %0b", slice, addr, err, expect_err));
  endtask

  task automatic write(logic [11:0] addr, logic [31:0] data, input bit expect_err = 0,
                       input logic [3:0] strb = 4'hF);
    bit          err;
    logic [31:0] unused;
    xfer(1, addr, data, strb, unused, err);
    if (err !== expect_err)
      tb_error($sformatf("apb %0d: write 0x%03h PSLVERR %0b, expected %0b", slice, addr, err, expect_err));
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] exp, logic [31:0] mask = '1);
    logic [31:0] d;
    read(addr, d);
    if ((d & mask) !== (exp & mask))
      tb_error($sformatf("apb %0d: 0x%03h reads %08h, expected %08h (mask %08h)", slice, addr, d, exp, mask));
  endtask

endclass
