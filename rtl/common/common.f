rtl/pkg/blr_pkg.sv
rtl/common/blr_ram_pkg.sv
rtl/common/blr_secded_pkg.sv
rtl/common/blr_ram_sp_macro.sv
rtl/common/blr_ram_1r1w_macro.sv
rtl/common/blr_ram_sp.sv
rtl/common/blr_ram_1r1w.sv
rtl/common/blr_clock_gate.sv
rtl/common/blr_clock_gate_warm.sv
rtl/common/blr_reset_sync.sv
rtl/common/blr_fifo.sv
rtl/common/blr_onehot_to_bin.sv
rtl/common/blr_prio_enc.sv
rtl/common/blr_rr_arb.sv
rtl/common/blr_secded_enc.sv
rtl/common/blr_secded_dec.sv
rtl/common/blr_secded72_enc.sv
rtl/common/blr_secded72_dec.sv
rtl/common/blr_tag_ecc_enc.sv
rtl/common/blr_tag_ecc_dec.sv
rtl/common/blr_sf_ecc_enc.sv
rtl/common/blr_sf_ecc_dec.sv
