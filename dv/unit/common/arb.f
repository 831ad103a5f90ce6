-f rtl/common/common.f
dv/unit/common/tb_rr_arb_check.sv
dv/unit/common/tb_prio_enc_check.sv
dv/unit/common/tb_common_arb.sv
