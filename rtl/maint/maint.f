rtl/maint/blr_maint_pkg.sv
rtl/maint/blr_maint.sv
