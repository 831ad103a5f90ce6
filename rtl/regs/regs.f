rtl/regs/blr_regs_err_log.sv
rtl/regs/blr_regs_events.sv
rtl/regs/blr_regs.sv
