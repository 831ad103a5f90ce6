# =============================================================================
# config.mk : data bank as a hard block of the data array
# =============================================================================
SYN_BLOCK = blr_data_bank
include $(SYN_ROOT)/syn/config.mk
