rtl/maint/blr_maint.sv
