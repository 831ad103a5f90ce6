+define+BLR_TB_STANDIN
rtl/pkg/blr_pkg.sv
dv/env/blr_slice_standin.sv
+incdir+dv/env
+incdir+dv/tests
dv/env/blr_tb_pkg.sv
dv/coverage/blr_cover_pkg.sv
dv/tests/blr_test_pkg.sv
dv/env/blr_ram_probe.sv
dv/env/blr_slice_if.sv
dv/tb/blr_tb_top.sv
