rtl/pkg/blr_pkg.sv
rtl/power/blr_power_pkg.sv
rtl/power/blr_power_sleep.sv
rtl/power/blr_power_ctrl.sv
dv/unit/power/tb_power_ctrl.sv
