# =============================================================================
# config.mk : memory port write side as a hard block
# =============================================================================
SYN_BLOCK = blr_mem_wr
include $(SYN_ROOT)/syn/config.mk
