+define+BLR_SETS=256
-f rtl/common/common.f
dv/unit/common/tb_secded_check.sv
dv/unit/common/tb_common_secded.sv
