[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -DBLR_NO_SVA -DBLR_FORMAL --top blr_fifo_formal -G WIDTH=2 -G DEPTH=3 blr_fifo.sv blr_fifo_check.sv blr_fifo_formal.sv
depth4: read_slang -DBLR_NO_SVA -DBLR_FORMAL --top blr_fifo_formal -G WIDTH=2 -G DEPTH=4 blr_fifo.sv blr_fifo_check.sv blr_fifo_formal.sv
prep -top blr_fifo_formal

[files]
rtl/include/blr_assert.svh
rtl/common/blr_fifo.sv
formal/blr_check.svh
formal/blr_fifo_check.sv
formal/blr_fifo_formal.sv
