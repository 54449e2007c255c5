POPPY ?= poppy
GATESYN ?= gatesyn
SYNTH_THREADS ?= $(shell nproc)

-include syn/asap7.mk

# SIMULATOR
sim-%: FORCE
	@mkdir -p build/$*
	@$(POPPY) sim --timescale $(TIMESCALE) -f dv/unit/$*.f --top tb --seed $(SEED) \
	  > build/$*/sim.log 2>&1 \
	  && grep -qx PASS build/$*/sim.log \
	  || { tail -20 build/$*/sim.log; echo "$*: FAIL in poppy (build/$*/sim.log)"; exit 1; }
	@echo "$*: PASS in poppy"

# ELABORATION WITH THE CHIP RULES
# Latches, combinational loops and undriven or multiply driven nets are refused. The clock gate
# is the one latch and stays a black box.
ELAB_RULES := --rules chip --no-latches --blackbox $(CLOCK_GATE)
MODEL_BOXES := $(addprefix --ours ,$(MACRO_FILES)) \
  $(addprefix --blackbox ,$(basename $(notdir $(filter-out syn/models/chb_%,$(MACRO_FILES)))))

elab: $(addprefix elab-,$(BUILDS))

elab-%: check-top-%
	@mkdir -p build/elab
	$(GATESYN) lint --top $(TOP) $(PARAMS_$*) $(ELAB_RULES) -f $(FILES_$*) > build/elab/$*.log 2>&1 \
	  || { cat build/elab/$*.log; exit 1; }
	@echo "elab $*: no latch, loop, undriven or multiply driven net"

elab-common: $(addprefix elab-common-,$(filter-out $(CLOCK_GATE),$(COMMON_MODULES))) \
  $(addprefix elab-macros-,$(MACRO_SHAPES) $(CLOCK_GATE))
	@echo "elab-common: no latch, loop, undriven or multiply driven net in the wrappers"

elab-common-%:
	$(GATESYN) lint --top $* $(ELAB_RULES) $(COMMON_FILES)

elab-macros-$(CLOCK_GATE):
	$(GATESYN) lint --top $(CLOCK_GATE) -DCHB_ASAP7_MACROS --rules chip --no-latches $(MODEL_BOXES) \
	  $(COMMON_FILES)

elab-macros-%:
	$(GATESYN) lint --top $(call shape_word,$*,1) $(call shape_args,$*) $(ELAB_RULES) $(MODEL_BOXES) \
	  $(COMMON_FILES)

# SYNTHESIS
# Full size, default build, slow corner, on the ASAP7 macros. Macro libraries go last because the
# first library sets the time unit.
synth: check-top-default
	@mkdir -p build/synth
	$(GATESYN) --top $(TOP) $(PARAMS_default) -D CHB_ASAP7_MACROS \
	  $(foreach lib,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),--lib $(lib)) \
	  $(foreach cells,$(ASAP7_DONT_USE),--dont-use '$(cells)') \
	  --sdc syn/chb_top.sdc --same-polarity --threads $(SYNTH_THREADS) \
	  --stat build/synth/$(TOP).stat -o build/synth/$(TOP).v -f $(FILES_default) \
	  > build/synth/$(TOP).log 2>&1 || { tail -40 build/synth/$(TOP).log; exit 1; }
	@tail -5 build/synth/$(TOP).stat
