# =============================================================================
# config.mk : write-back buffer as a hard block of the memory port
# =============================================================================
SYN_BLOCK = blr_mem_wbb
include $(SYN_ROOT)/syn/config.mk
