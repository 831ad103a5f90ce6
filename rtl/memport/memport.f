rtl/memport/blr_mem_wbb.sv
rtl/memport/blr_mem_rd.sv
rtl/memport/blr_mem_wr.sv
rtl/memport/blr_mem_port.sv
