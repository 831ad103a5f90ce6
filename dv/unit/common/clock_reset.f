-f rtl/common/common.f
dv/unit/common/tb_common_clock_reset.sv
