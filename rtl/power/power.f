rtl/power/blr_power_ctrl.sv
