# =============================================================================
# config.mk : tag pipeline stage as a hard block of the pipeline
# =============================================================================
SYN_BLOCK = blr_tag_pipe_forward_stage
include $(SYN_ROOT)/syn/config.mk
