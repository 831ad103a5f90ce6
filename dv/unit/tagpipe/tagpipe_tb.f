rtl/pkg/blr_pkg.sv
rtl/common/blr_ram_pkg.sv
rtl/common/blr_secded_pkg.sv
rtl/common/blr_ram_sp_macro.sv
rtl/common/blr_ram_sp.sv
rtl/common/blr_clock_gate.sv
rtl/common/blr_onehot_to_bin.sv
rtl/common/blr_prio_enc.sv
rtl/common/blr_secded_enc.sv
rtl/common/blr_secded_dec.sv
rtl/common/blr_tag_ecc_enc.sv
rtl/common/blr_tag_ecc_dec.sv
rtl/common/blr_sf_ecc_enc.sv
rtl/common/blr_sf_ecc_dec.sv
rtl/tagpipe/blr_tag_pipe_pkg.sv
rtl/tagpipe/blr_tag_rrip_pick.sv
rtl/tagpipe/blr_tag_pipe_lookup.sv
rtl/tagpipe/blr_tag_pipe_request.sv
rtl/tagpipe/blr_tag_pipe_maint.sv
rtl/tagpipe/blr_tag_pipe_decide.sv
rtl/tagpipe/blr_tag_pipe_array.sv
rtl/tagpipe/blr_tag_pipe_forward_stage.sv
rtl/tagpipe/blr_tag_pipe_lookup_stage.sv
rtl/tagpipe/blr_tag_pipe_decide_stage.sv
rtl/tagpipe/blr_tag_pipe_result.sv
rtl/tagpipe/blr_tag_pipe.sv
rtl/partition/blr_partition.sv
dv/unit/tagpipe/tagpipe_tb_pkg.sv
dv/unit/tagpipe/tb_tagpipe.sv
