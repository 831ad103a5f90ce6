--output-split-cfuncs 2000
-f rtl/common/common.f
-f rtl/tracker/tracker.f
dv/unit/tracker/tracker_tb_if.sv
dv/unit/tracker/tracker_tb_pkg.sv
dv/unit/tracker/tracker_tb.sv
+incdir+formal
formal/blr_tracker_chain_check.sv
