-f rtl/blr_slice.f
+incdir+dv/env
+incdir+dv/tests
dv/env/blr_tb_pkg.sv
dv/tests/blr_test_pkg.sv
dv/env/blr_slice_if.sv
dv/tb/blr_tb_top.sv
dv/env/blr_ram_probe.sv
dv/env/blr_tag_shadow.sv
dv/env/blr_power_probe.sv
dv/tests/blr_perf_probe.sv
dv/tests/blr_perf_entry_probe.sv
dv/tests/blr_retry_probe.sv
