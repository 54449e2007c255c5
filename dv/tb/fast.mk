# Read after the Verilator makefile, so that TB_FAST_FLAGS reach the design's fast objects, their
# precompiled header and the Verilator runtime alone
$(VK_OBJS_FAST): override OPT_FAST += $(TB_FAST_FLAGS)
$(VK_GLOBAL_OBJS): override OPT_GLOBAL += $(TB_FAST_FLAGS)
