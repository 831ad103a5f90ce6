# =============================================================================
# config.mk : snoop response collection as a hard block
# =============================================================================
SYN_BLOCK = blr_snoop_collect

# The whole engine at 40 % stopped in detailed routing on congestion, and the
# collection holds most of its cells
export CORE_UTILIZATION = 30

include $(SYN_ROOT)/syn/config.mk
