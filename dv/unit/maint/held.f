+define+BLR_SETS=256
+incdir+dv/unit/maint
rtl/pkg/blr_pkg.sv
rtl/common/blr_fifo.sv
rtl/common/blr_prio_enc.sv
rtl/common/blr_onehot_to_bin.sv
rtl/maint/blr_maint_pkg.sv
rtl/maint/blr_maint.sv
rtl/power/blr_power_pkg.sv
rtl/power/blr_power_ctrl.sv
rtl/regs/blr_regs_err_log.sv
rtl/regs/blr_regs_events.sv
rtl/regs/blr_regs.sv
dv/env/blr_regs_tb_pkg.sv
dv/unit/maint/tb_maint_held.sv
