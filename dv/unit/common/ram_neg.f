-f rtl/common/common.f
dv/unit/common/tb_common_ram_neg.sv
