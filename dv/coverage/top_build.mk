# =============================================================================
# top_build.mk
# Optimization levels of the top-level Verilator build
# =============================================================================

# Read after the makefile that Verilator writes, so these levels win
OPT_FAST   := -O1
OPT_SLOW   := -O0
OPT_GLOBAL := -O1

# The files of LARGE_OBJS hold the testbench's tests, which Verilator inlines
# into one function of about 500,000 lines. That takes minutes to compile
# even at -O0, so they stay at -O0, with the header of the slow files.
ifneq ($(strip $(LARGE_OBJS)),)
$(LARGE_OBJS): private OPT_FAST := $(OPT_SLOW)
$(LARGE_OBJS): private VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
$(LARGE_OBJS): $(VK_PCH_H).slow.gch
endif
