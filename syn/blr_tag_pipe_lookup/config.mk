# =============================================================================
# config.mk : tag pipeline lookup as a hard block of its stage
# =============================================================================
SYN_BLOCK = blr_tag_pipe_lookup
include $(SYN_ROOT)/syn/config.mk
