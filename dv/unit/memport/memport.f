-f rtl/common/common.f
-f rtl/memport/memport.f
dv/unit/memport/tb_mem_port.sv
