FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM

# Standard cells at the slow (SS, 0.63 V, 100 C) and fast (FF) corners, regular threshold
ASAP7_SLOW_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_FAST_LIBS := $(subst _SS_,_FF_,$(ASAP7_SLOW_LIBS))

# Cells that the flow keeps out of synthesis: the smallest drives and the scan and gating cells
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Macros behind the RAM wrappers, one Liberty view for all corners
ASAP7_MACROS := $(basename $(notdir $(filter syn/models/fake%,$(shell cat syn/models/models.f 2>/dev/null))))
ASAP7_MACRO_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(ASAP7_MACROS)))
ASAP7_MACRO_LEFS := $(addprefix $(ASAP7_DIR)/lef/,$(addsuffix .lef,$(ASAP7_MACROS)))
