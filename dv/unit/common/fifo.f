-f rtl/common/common.f
dv/unit/common/tb_fifo_check.sv
dv/unit/common/tb_common_fifo.sv
+incdir+formal
formal/blr_fifo_check.sv
