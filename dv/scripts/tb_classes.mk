# =============================================================================
# tb_classes.mk : testbench classes of a model without optimization
# =============================================================================

# Read after the model's own makefile, which defines the object lists
TB_CLASS_OBJS := $(filter $(addprefix $(VM_PREFIX)_,blr_test_pkg__% blr_tb_pkg__% blr_cover_pkg__%), \
                   $(VK_OBJS_FAST))

# The slow header is the one built without optimization, and a precompiled header
# is only loaded by a compile with the same options. The variables are private so
# that the fast header, a prerequisite of these objects too, keeps its own.
$(TB_CLASS_OBJS): private override OPT_FAST := $(OPT_SLOW)
$(TB_CLASS_OBJS): private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(TB_CLASS_OBJS): $(VK_PCH_H).slow.gch
