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
