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

# Elaboration alone, which tells a mutant that does not build from one that fails its test
sim-elab-%: FORCE
	@mkdir -p build/$*
	@$(POPPY) elab --timescale $(TIMESCALE) -f dv/unit/$*.f --top tb > build/$*/elab.log 2>&1 \
	  || { tail -20 build/$*/elab.log; echo "$*: does not elaborate in poppy (build/$*/elab.log)"; exit 1; }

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
# Full size, each build in turn, slow corner, on the ASAP7 macros. Macro libraries go last because
# the first library sets the time unit. The script writes the estimate and the worst paths of each
# clock beside the netlist, and the check fails on a missing report or a negative setup slack with
# ideal clocks. Both builds run even when the first fails.
SYNTH_CLOCKS := core_clk smp_clk

synth:
	@status=0; \
	for build in $(BUILDS); do \
	  $(MAKE) --no-print-directory synth-build-$$build || status=1; \
	done; \
	for build in $(BUILDS); do \
	  cat build/synth/$$build/check.txt 2>/dev/null || echo "synth $$build: FAIL, no check"; \
	done; \
	exit $$status

synth-build-%: check-top-%
	@rm -rf build/synth/$*
	@mkdir -p build/synth/$*
	$(GATESYN) tools/synth.tcl build/synth/$* $(TOP) $(SYNTH_THREADS) syn/chb_top.sdc $(FILES_$*) \
	  '$(patsubst -G%,%,$(PARAMS_$*))' CHB_ASAP7_MACROS \
	  '$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)' '$(ASAP7_DONT_USE)' \
	  > build/synth/$*/$(TOP).log 2>&1 || { tail -40 build/synth/$*/$(TOP).log; exit 1; }
	@tail -5 build/synth/$*/$(TOP).stat
	@grep -h 'FLOW-040' build/synth/$*/$(TOP).log
	@tools/synth_check.sh build/synth/$* $(TOP) $* $(SYNTH_CLOCKS) > build/synth/$*/check.txt; \
	  status=$$?; cat build/synth/$*/check.txt; exit $$status

# One unit of the default build alone, at the slow corner, with its own constraints in
# syn/<unit>.sdc (synth-chb_itf). UNIT_PARAMS overrides its parameters
# (synth-chb_itf UNIT_PARAMS=SAMPLES=2), and the reports then go to build/synth-<unit>-<values>
# (build/synth-chb_itf-SAMPLES2).
UNIT_PARAMS ?=
unit_tag = $(if $(strip $(UNIT_PARAMS)),-$(subst =,,$(subst $(space),-,$(strip $(UNIT_PARAMS)))))

synth-%: syn/%.sdc
	@mkdir -p build/synth-$*$(unit_tag)
	$(GATESYN) tools/synth.tcl build/synth-$*$(unit_tag) $* $(SYNTH_THREADS) syn/$*.sdc \
	  $(FILES_default) '$(UNIT_PARAMS)' CHB_ASAP7_MACROS '$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)' \
	  '$(ASAP7_DONT_USE)' > build/synth-$*$(unit_tag)/$*.log 2>&1 \
	  || { tail -40 build/synth-$*$(unit_tag)/$*.log; exit 1; }
	@tail -5 build/synth-$*$(unit_tag)/$*.stat
	@grep -h 'FLOW-040' build/synth-$*$(unit_tag)/$*.log

# The acquisition control unit alone, same corner and libraries, for its timing figure.
ACQ_SYNTH_FILES := $(shell grep -E '^rtl/(chb_pkg|chb_code_pkg|chb_acq_pkg|chb_acq_core_pkg|common/chb_ram_sp|chb_acq(_[a-z]+)?)\.sv$$' $(FILES_default) 2>/dev/null)

synth-acq:
	@mkdir -p build/synth_acq
	@printf '%s\n' $(ACQ_SYNTH_FILES) > build/synth_acq/files.f
	$(GATESYN) tools/synth.tcl build/synth_acq chb_acq $(SYNTH_THREADS) syn/chb_acq.sdc \
	  build/synth_acq/files.f NUM_STREAMS=2 CHB_ASAP7_MACROS \
	  '$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)' '$(ASAP7_DONT_USE)' \
	  > build/synth_acq/chb_acq.log 2>&1 || { tail -40 build/synth_acq/chb_acq.log; exit 1; }
	@tail -5 build/synth_acq/chb_acq.stat
	@grep -h 'FLOW-040' build/synth_acq/chb_acq.log

# The loop engine alone, on the same libraries and macros, against its own clock constraint.
synth-loop: check-top-default
	@mkdir -p build/synth_loop
	$(GATESYN) tools/synth.tcl build/synth_loop chb_loop $(SYNTH_THREADS) syn/chb_loop.sdc \
	  $(FILES_default) '' CHB_ASAP7_MACROS '$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)' \
	  '$(ASAP7_DONT_USE)' > build/synth_loop/chb_loop.log 2>&1 \
	  || { tail -40 build/synth_loop/chb_loop.log; exit 1; }
	@tail -5 build/synth_loop/chb_loop.stat
	@grep -h 'FLOW-040' build/synth_loop/chb_loop.log

# TOP-LEVEL HARNESS IN THE SIMULATOR
# The harness of dv/tb/tb.mk, built by poppy's Verilator front end with that file's options,
# sources and flags, without coverage, which poppy does not count. poppy verilate refuses --two-state, so the random two-state start comes from
# the harness, which passes +verilator+rand+reset+2 and a seed drawn from the test's seed.
SIM_TOP_NAMES := ca_one_channel refused_reasons smp_reset_mid_traffic pps_edges
SIM_TOP_RUNS := $(foreach build,$(BUILDS),$(foreach test,$(SIM_TOP_NAMES),build/tb/sim-$(build)/$(test)))
SIM_TOP_JOBS ?= $(shell nproc)

.PHONY: sim-top sim-top-runs

build/tb/sim-%/build.status: FORCE
	@mkdir -p $(@D)
	@if $(MAKE) --no-print-directory -f dv/tb/tb.mk TB_BUILD=$* TB_DIR=$(@D) \
	  VERILATOR='$(POPPY) verilate' TB_COVERAGE= build > $(@D)/harness.out 2>&1; \
	  then echo ok > $@; else echo failed > $@; fi

build/tb/sim-%.result: FORCE | build/tb/sim-$$(firstword $$(subst /, ,$$*))/build.status
	@harness=$(dir $@); \
	if [ "$$(cat $${harness}build.status)" != ok ]; then \
	  echo "FAIL $(notdir $*): harness build failed ($${harness}harness.out)" > $@; \
	elif $${harness}tb_top --test $(notdir $*) > build/tb/sim-$*.log 2>&1 \
	  && tail -n 1 build/tb/sim-$*.log | grep -q '^PASS $(notdir $*) '; then \
	  tail -n 1 build/tb/sim-$*.log > $@; \
	else \
	  { tail -n 1 build/tb/sim-$*.log | grep '^FAIL ' \
	    || echo "FAIL $(notdir $*): no result line (build/tb/sim-$*.log)"; } > $@; \
	fi

sim-top-runs: $(addsuffix .result,$(SIM_TOP_RUNS))

# Each test takes minutes in poppy, so the runs go in parallel.
sim-top:
	@$(MAKE) --no-print-directory -j $(SIM_TOP_JOBS) sim-top-runs
	@passed=0; failed=0; \
	for run in $(SIM_TOP_RUNS); do \
	  build=$${run#build/tb/sim-}; build=$${build%%/*}; \
	  echo "$$build: $$(cat $$run.result)"; \
	  if grep -q '^PASS ' $$run.result; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	for build in $(BUILDS); do \
	  [ "$$(cat build/tb/sim-$$build/build.status)" = ok ] \
	    || { echo "$$build: harness build failed"; tail -20 build/tb/sim-$$build/harness.out; }; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

# FORMAL PROPERTIES IN THE SIMULATOR
# The wrappers of dv/formal under random clocks and stimulus, with their assertions live, on the
# seed in the result's name (build/formal/sim.3.result runs seed 3).
build/formal/sim.%.result: FORCE
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	if $(POPPY) sim --timescale $(TIMESCALE) -f dv/formal/tb_fv.f --top tb --seed $* \
	  > build/formal/sim.$*.log 2>&1 && grep -qx PASS build/formal/sim.$*.log; \
	  then result=PASS; else result=FAIL; fi; \
	echo "$$result $$(( $$(date +%s) - start )) s, seed $*" > $@

# SYNTHESIS OF ONE UNIT
# A unit alone with its own constraints (syn/<unit>.sdc) and file list (syn/<unit>.f), at the slow
# corner on the ASAP7 macros, for a unit that is not yet reached from the top.
synth-unit-%:
	@mkdir -p build/synth-$*
	$(GATESYN) tools/synth.tcl build/synth-$* $* $(SYNTH_THREADS) syn/$*.sdc syn/$*.f '' \
	  CHB_ASAP7_MACROS '$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)' '$(ASAP7_DONT_USE)' \
	  > build/synth-$*/$*.log 2>&1 || { tail -40 build/synth-$*/$*.log; exit 1; }
	@tail -5 build/synth-$*/$*.stat
	@grep -h 'FLOW-040' build/synth-$*/$*.log

# PLACE AND ROUTE OF ONE UNIT
# gatesyn at the slow corner with the stages that guide eqcheck, then laypnr under the stock flow
# from that netlist, then eqcheck of the routed netlist against the unit's RTL. Each step appends
# its name, exit code and seconds to build/pnr/<unit>/steps.txt, and the first that fails ends the
# unit. make pnr reads these lines beside the flow's reports. A unit is its module unless
# PNR_TOP_<unit> names another, so one module can be laid out under two sets of parameters.
LAYPNR ?= laypnr
EQCHECK ?= eqcheck
PNR_CORES ?= 4
PNR_EQ_BUDGET ?= 3600

pnr_libs = $(addprefix --lib ,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS))
pnr_top = $(or $(PNR_TOP_$(1)),$(1))
pnr_quoted = $(subst $(space),$(comma) ,$(foreach word,$(1),'$(word)'))
space := $(subst ,, )
comma := ,

# $(call pnr_step,unit,step,command)
pnr_step = start=$$(date +%s); ( $(3) ) > build/pnr/$(1)/$(2).log 2>&1; code=$$?; \
  echo "$(2) $$code $$(( $$(date +%s) - start ))" >> build/pnr/$(1)/steps.txt; [ $$code -eq 0 ]

pnr-unit-%: FORCE
	@rm -rf build/pnr/$* && mkdir -p build/pnr/$*/synth build/pnr/$*/eq/in
	@echo "pnr $*: synthesis, layout and equivalence in build/pnr/$*"
	@$(call pnr_step,$*,synthesis,$(GATESYN) --top $(call pnr_top,$*) $(PNR_PARAMS_$*) \
	  -DCHB_ASAP7_MACROS $(pnr_libs) $(addprefix --dont-use ,$(ASAP7_DONT_USE)) --sdc syn/pnr.sdc \
	  --same-polarity \
	  --threads $(PNR_CORES) --stages build/pnr/$*/synth/stages --stat build/pnr/$*/synth/stat.txt \
	  -o build/pnr/$*/synth/$*.v -f $(FILES_default)) \
	&& $(call pnr_step,$*,layout,$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$* PNR_TOP=$(call pnr_top,$*) \
	  PNR_NETLIST=$(CURDIR)/build/pnr/$*/synth/$*.v \
	  WORK_HOME=$(CURDIR)/build/pnr/$*/flow OPENROAD_EXE=$$(command -v $(LAYPNR)) \
	  NUM_CORES=$(PNR_CORES) finish) \
	&& $(call pnr_step,$*,equivalence,$(GATESYN) ref --top $(call pnr_top,$*) $(PNR_PARAMS_$*) \
	  -DCHB_ASAP7_MACROS $(pnr_libs) -o build/pnr/$*/eq/in/ref.v \
	  --findings build/pnr/$*/eq/in/ref.found \
	  -f $(FILES_default) \
	  && cp build/pnr/$*/flow/results/asap7/$*/base/6_final.v build/pnr/$*/eq/in/net.v \
	  && cp -r build/pnr/$*/synth/stages build/pnr/$*/eq/in/stages \
	  && printf '%s\n' "input_paths:" "  - ['in/ref.v'$(comma) 'in/ref.v.boxes']" \
	    "  - ['in/net.v'$(comma) 'in/ref.v.boxes']" "verilog_design1_top: '$(call pnr_top,$*)'" \
	    "verilog_design2_top: '$(call pnr_top,$*)'" \
	    "liberty_files: [$(call pnr_quoted,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS))]" \
	    "mode: replace" "golden_x: free" "coarse_cells: true" \
	    "clock: [$(call pnr_quoted,$(or $(PNR_CLOCKS_$*),i_clk))]" \
	    $(if $(word 2,$(PNR_CLOCKS_$*)),"control_rule: off") \
	    "hints: ['in/stages']" "budget_wall_s: $(PNR_EQ_BUDGET)" "threads: $(PNR_CORES)" \
	    > build/pnr/$*/eq/job.yaml \
	  && cd build/pnr/$*/eq && $(EQCHECK) --config job.yaml) \
	|| echo "pnr $*: stopped at $$(tail -n 1 build/pnr/$*/steps.txt)"

# GATE-LEVEL TEST
# The netlist of make synth in poppy, four-state from unknown values, on the kit's cell models
# without timing and the behavioural macro models. The kit's own model of the clock gate cell
# stands in for the one in syn/models. This run checks that every control output is known after
# reset.
GATE_CELL_MODELS = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v)) \
  $(ASAP7_DIR)/verilog/stdcell/empty.v
GATE_MACRO_MODELS = $(filter-out syn/models/ICG%,$(MACRO_FILES))
GATE_TIME := /usr/bin/time -v
GATE_TOP_JOBS ?= 3

build/gate/reset.result: FORCE
	@mkdir -p $(@D)
	@if [ ! -s $(GATE_NETLIST) ]; then \
	  echo "FAIL reset test: $(GATE_NETLIST) is missing, run make synth" > $@; \
	elif $(POPPY) sim --timescale $(TIMESCALE) -nospecify rtl/chb_pkg.sv $(GATE_CELL_MODELS) \
	  $(GATE_MACRO_MODELS) $(GATE_NETLIST) dv/gate/tb_gate.sv --top tb --seed $(SEED) \
	  > build/gate/sim.log 2>&1 && grep -qx PASS build/gate/sim.log; then \
	  echo "PASS reset and register test" > $@; \
	else \
	  echo "FAIL reset and register test (build/gate/sim.log)" > $@; \
	fi

# The top-level harness on the same netlist, built once by poppy's Verilator front end on the cell
# models written from the Liberty functions, runs each test of GATE_TOP_TEST from random register
# and memory contents, and each test writes its own result. Verilator itself had not finished
# verilating the netlist after 20 minutes, so poppy builds it. GNU time writes the seconds and the
# peak memory of the build and of each run beside their logs.
GATE_TOP_RESULTS = $(foreach test,$(GATE_TOP_TEST),build/gate/top/$(test).result)

build/gate/top/harness.status: FORCE $(GATE_CELLS)
	@mkdir -p $(@D)
	@if [ ! -s $(GATE_NETLIST) ]; then \
	  echo "$(GATE_NETLIST) is missing, run make synth" > $@; \
	elif $(GATE_TIME) -o build/gate/top/harness.time $(MAKE) --no-print-directory -f dv/tb/tb.mk \
	  TB_DIR=build/gate/top VERILATOR='$(POPPY) verilate' TB_NETLIST=$(GATE_NETLIST) \
	  TB_NETLIST_MODELS='$(GATE_CELLS) $(MACRO_FILES)' \
	  TB_VERILATOR_FLAGS='--timescale 1ns/1ps --verilate-jobs $(GATE_TOP_JOBS) --build-jobs $(GATE_TOP_JOBS)' \
	  build > build/gate/top/harness.out 2>&1; then \
	  echo ok > $@; \
	else \
	  echo "harness build failed (build/gate/top/harness.out)" > $@; \
	fi

build/gate/top/%.result: FORCE | build/gate/top/harness.status
	@rm -f build/gate/top/$*.log build/gate/top/$*.time
	@if [ "$$(cat build/gate/top/harness.status)" != ok ]; then \
	  echo "FAIL $*: $$(cat build/gate/top/harness.status)" > $@; \
	elif $(GATE_TIME) -o build/gate/top/$*.time build/gate/top/tb_top --test $* \
	  > build/gate/top/$*.log 2>&1 && tail -n 1 build/gate/top/$*.log | grep -q '^PASS $* '; then \
	  tail -n 1 build/gate/top/$*.log > $@; \
	else \
	  { tail -n 1 build/gate/top/$*.log | grep '^FAIL ' \
	    || echo "FAIL $*: no result line (build/gate/top/$*.log)"; } > $@; \
	fi

gate-test: build/gate/reset.result $(GATE_TOP_RESULTS)
	@cat $^
	@for step in harness $(GATE_TOP_TEST); do \
	  sed -n -e "s/^\s*User time (seconds): /gate $$step: CPU time (user) /p" \
	    -e "s/^\s*Elapsed (wall clock) time (h:mm:ss or m:ss): /gate $$step: wall time /p" \
	    -e "s/^\s*Maximum resident set size (kbytes): /gate $$step: peak kB /p" \
	    build/gate/top/$$step.time 2>/dev/null; \
	done
	@status=0; \
	for result in $^; do grep -q '^PASS' $$result || status=1; done; \
	[ -n "$(strip $(GATE_TOP_TEST))" ] || { echo "gate-test: GATE_TOP_TEST names no test"; status=1; }; \
	exit $$status
