+define+BLR_SETS=256
+incdir+dv/unit/maint
rtl/pkg/blr_pkg.sv
rtl/common/blr_fifo.sv
rtl/maint/blr_maint_pkg.sv
rtl/maint/blr_maint.sv
dv/unit/maint/tb_maint_scrub.sv
