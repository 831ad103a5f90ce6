# =============================================================================
# config.mk : memory port read side as a hard block
# =============================================================================
SYN_BLOCK = blr_mem_rd
include $(SYN_ROOT)/syn/config.mk
