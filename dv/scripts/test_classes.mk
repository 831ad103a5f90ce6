# =============================================================================
# test_classes.mk : test classes of a model without optimization
# =============================================================================

# Read after the model's own makefile, which defines the object lists
TEST_CLASS_OBJS := $(filter $(VM_PREFIX)_blr_test_pkg__%,$(VK_OBJS_FAST))

# The slow header is the one built without optimization, and a precompiled header
# is only loaded by a compile with the same options. The variables are private so
# that the fast header, a prerequisite of these objects too, keeps its own.
$(TEST_CLASS_OBJS): private override OPT_FAST := $(OPT_SLOW)
$(TEST_CLASS_OBJS): private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(TEST_CLASS_OBJS): $(VK_PCH_H).slow.gch
