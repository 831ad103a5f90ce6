-f rtl/common/common.f
dv/unit/common/tb_ram_sp_check.sv
dv/unit/common/tb_ram_1r1w_check.sv
dv/unit/common/tb_ram_backdoor_check.sv
dv/unit/common/tb_common_ram.sv
