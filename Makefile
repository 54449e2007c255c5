TOP := chb_top
BUILDS := default minimal
PARAMS_default := -GNUM_STREAMS=2 -GHAS_ITF=1 -GHAS_LOOP=1 -GHAS_WIDE=1
PARAMS_minimal := -GNUM_STREAMS=1 -GHAS_ITF=0 -GHAS_LOOP=0 -GHAS_WIDE=0
FILES_default := rtl/chb_default.f
FILES_minimal := rtl/chb_minimal.f
CLOCK_GATE := chb_clock_gate

VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
SEED ?= 1
TIMESCALE := 1ns/1ps
VERILATOR_JOBS ?= 2

# Every Verilator build of the tests counts line, branch and cover points, so make test also
# writes the data of make coverage. The cover points are bound in from dv/cover.
COVERAGE_FLAGS := --coverage-line --coverage-user
COVER_POINTS := dv/cover/chb_cover.sv

# SELF-CHECKING TESTS
# A unit test is dv/unit/<name>.sv (module tb) with its file list dv/unit/<name>.f. It runs
# under Verilator and again in the simulator, and passes on exit 0 with a line PASS.
UNIT_TESTS += tb_async_fifo
UNIT_TESTS += tb_buf
UNIT_TESTS += tb_code
UNIT_TESTS += tb_fe
UNIT_TESTS += tb_itf
UNIT_TESTS += tb_host
UNIT_TESTS += tb_sched
UNIT_TESTS += tb_time
UNIT_TESTS += tb_corr_code
UNIT_TESTS += tb_acq
UNIT_TESTS += tb_fft
UNIT_TESTS += tb_det
UNIT_TESTS += tb_loop_queue

# A top-level test is <build>.<label>, run by the harness of that build (dv/tb/tb.mk) with
# --test <label>, or with the arguments in TOP_ARGS_<label> where the label names a variant.
TOP_NAMES := ca_one_channel multi_channel all64_random_updates code_epoch_lane15 \
  negative_doppler_wrap data_bit_edge start_stop_every_lane same_block_events \
  two_updates_one_block gain_dc_under_traffic real_if_track refused_reasons overrun_lagging \
  ring_fill axi_errors meas_overrun smp_reset_mid_traffic core_reset_quiesce pps_edges \
  pps_edges_16m time_mark time_mark_16m ca_one_channel_16m throughput_short cancel_pending \
  generation_restart stop_discards_updates start_limits sched_through_limits watermark_irq irq_w1c \
  quiesce_resume ring_end_bursts meas_ring_errors gain_dc_all64 code_ram_in_use epoch_not_ahead \
  start_old_margin power_on_reset_order itf_registers itf_cw_track itf_two_tones itf_moving_tone \
  itf_pulses itf_time_pps itf_apply_traffic itf_restart itf_apply_traffic_16m itf_notch_clamp \
  itf_blank_index itf_latency
TOP_NAMES += time_mark_lost
TOP_NAMES += acq_gps_detect acq_noise_only acq_confirm acq_sizes \
  acq_memory_code acq_cache acq_handoff acq_refusals acq_abort_break acq_core_reset acq_overrun \
  acq_noncoherent2 acq_target acq_weak_detect acq_strong_4096 acq_exponents_apart acq_start_step \
  acq_handoff_wrap acq_handoff_epoch
TOP_NAMES += throughput_loaded_short acq_target_loaded acq_reader_load acq_reader_overrun
TOP_NAMES += l5_track l5_short_cycle l5_acq
TOP_NAMES += index_wrap_track index_wrap_acq
TOP_NAMES += wide_absent
TOP_NAMES += prime_cancel_burst epoch_reenable_open epoch_settings_same_block epoch_break_record_held \
  acq_late_end epoch_settings_random takeover_latch takeover_random start_window epoch_far_ahead
# The minimal build runs the tests that touch a build option (an absent stream, interference unit
# or loop engine, the build register, the reset values, the latency compensation, the targets that
# both builds must meet) and those that reach lines, branches or cover points of that build that
# the others miss. The rest check nothing that differs between the builds, so they run in the
# default build alone. make test-minimal-all runs every name in the minimal build.
TOP_NAMES_minimal := ca_one_channel refused_reasons acq_refusals irq_w1c itf_registers \
  itf_apply_traffic itf_latency itf_time_pps throughput_loaded_short acq_target acq_target_loaded \
  power_on_reset_order smp_reset_mid_traffic core_reset_quiesce pps_edges pps_edges_16m time_mark \
  acq_handoff_epoch acq_reader_overrun same_block_events two_updates_one_block start_stop_every_lane \
  wide_absent vector_absent epoch_far_ahead takeover_latch takeover_random start_window
TOP_TESTS += $(addprefix default.,$(TOP_NAMES)) $(addprefix minimal.,$(TOP_NAMES_minimal))
# Loop engine tests, default build only
TOP_NAMES_default := loop_phase_lock loop_data_bit_edge loop_negative_doppler loop_bit_sync \
  loop_secondary_sync loop_all64 loop_restart loop_coherent_rule loop_lock_loss \
  loop_configs loop_min_delay_all64 loop_break_overrun loop_delay_fixed loop_ss_bounds loop_drop_last \
  loop_delay_stop_edge loop_irq_causes loop_ss_after_reset \
  index_wrap_loop index_wrap_loop_catch_up loop_catch_up
# Wide stream tests, default build only
TOP_NAMES_default += wide_track wide_epoch wide_epoch_real_if wide_index_wrap wide_index_wrap_47 \
  wide_short_cycle wide_acq wide_starts_ahead wide_loop wide_itf wide_smp_reset wide_rate_refused \
  wide_mixed_load wide_overload wide_itf_wrap
# Vector tracking tests, default build only
TOP_NAMES_default += vector_commit_rules vector_commit_wrap vector_mode_entry vector_restart \
  vector_stop_queued vector_wide vector_reset vector_loaded vector_handoff_entry vector_commit_far
TOP_TESTS += $(addprefix default.,$(TOP_NAMES_default))

# The top-level tests in COUNTING_TOPS run on the harness with the coverage counters, and every
# other test runs on a second harness of its build without them, about 3.5 times as fast. The six
# were chosen from the data of the 19 runs that counted in a complete make ci of tree f7abba6:
# together with the unit testbenches and the loop harness they reach every cover point of both
# builds, and they miss 17 lines and branches of the default build and 8 of the minimal build
# that the other 13 reached. Those now count as missed in the report. A test that must reach a
# cover point or a line that no counting run reaches is added here. After a change to the RTL or
# the cover points the choice can be made again with every run counting:
#   make test COUNT_ALL=1 && make choose-coverage-runs COUNT_ALL=1
COUNTING_TOPS := default.loop_ss_after_reset default.wide_itf_wrap default.wide_smp_reset \
  default.wide_overload minimal.core_reset_quiesce minimal.smp_reset_mid_traffic
ifeq ($(COUNT_ALL),1)
COUNTING_TOPS := $(TOP_TESTS)
endif
PLAIN_TOPS = $(filter-out $(COUNTING_TOPS),$(TOP_TESTS))
TOP_ARGS_pps_edges_16m := --test pps_edges --smp-ps 61094 --smp-phase-ps 777
TOP_ARGS_time_mark_16m := --test time_mark --smp-ps 61094 --smp-phase-ps 1234
TOP_ARGS_ca_one_channel_16m := --test ca_one_channel --smp-ps 61094 --length-ms 3
TOP_ARGS_throughput_short := --test throughput --length-ms 1
TOP_ARGS_throughput_loaded_short := --test throughput_loaded --length-ms 1
TOP_ARGS_vector_loaded := --test vector_loaded --length-ms 1
# 66 core cycles per ring word keep 64 catching-up channels busy for the whole search, and
# 3.02 cycles per word let the writer overtake the acquisition reader
TOP_ARGS_acq_reader_load := --test acq_reader_load --core-ps 3700
TOP_ARGS_acq_reader_overrun := --test acq_reader_overrun --core-ps 81000
TOP_ARGS_itf_apply_traffic_16m := --test itf_apply_traffic --smp-ps 61094
# The wrap tests start the sample index below 2^48 (dv/sim), so that it wraps to 0 about a
# millisecond into the run or sooner: 2^48 - 30000, 2^48 - 40000 and 2^48 - 20000.
TOP_ARGS_index_wrap_track := --test index_wrap_track +chb_index_start=281474976680656
TOP_ARGS_index_wrap_acq := --test index_wrap_acq +chb_index_start=281474976670656
TOP_ARGS_index_wrap_loop := --test index_wrap_loop +chb_index_start=281474976690656
TOP_ARGS_index_wrap_loop_catch_up := --test index_wrap_loop_catch_up +chb_index_start=281474976690656
# The four sets of vector_commit_rules lie on both sides of the wrap with 2^48 - 40000.
TOP_ARGS_vector_commit_wrap := --test vector_commit_rules +chb_index_start=281474976670656
# The wide index wraps at twice the main index: with 2^48 - 30000 both wrap on one instant, and
# with 2^47 - 30000 the wide index wraps alone.
TOP_ARGS_wide_index_wrap := --test wide_index_wrap +chb_index_start=281474976680656
TOP_ARGS_wide_index_wrap_47 := --test wide_index_wrap +chb_index_start=140737488325328
# The wide interference test starts at 2^48 - 16000, so that both indices wrap on one instant
# a quarter of a millisecond into the run.
TOP_ARGS_wide_itf_wrap := --test wide_itf_wrap +chb_index_start=281474976694656
# The reset tests let some synchronizer changes resolve a cycle late (dv/sim/chb_sync_bit.sv).
TOP_ARGS_smp_reset_mid_traffic := --test smp_reset_mid_traffic +chb_sync_jitter
TOP_ARGS_core_reset_quiesce := --test core_reset_quiesce +chb_sync_jitter
TOP_ARGS_power_on_reset_order := --test power_on_reset_order +chb_sync_jitter
TOP_ARGS_wide_smp_reset := --test wide_smp_reset +chb_sync_jitter

SIM_TESTS := $(UNIT_TESTS)

# The longest top-level tests start first, as soon as their harness is built, in the order of
# their run times on the harness that runs them. A test left off the list starts after them.
TOP_LONGEST := loop_drop_last loop_delay_fixed loop_irq_causes core_reset_quiesce acq_core_reset \
  acq_target_loaded stop_discards_updates l5_acq wide_overload acq_handoff_epoch acq_confirm \
  smp_reset_mid_traffic l5_track loop_break_overrun loop_bit_sync loop_secondary_sync l5_short_cycle \
  loop_ss_bounds acq_handoff vector_handoff_entry ring_fill data_bit_edge wide_acq gain_dc_under_traffic \
  code_epoch_lane15 acq_exponents_apart multi_channel code_ram_in_use loop_data_bit_edge \
  ca_one_channel acq_weak_detect same_block_events loop_lock_loss overrun_lagging loop_restart \
  wide_smp_reset itf_latency acq_handoff_wrap pps_edges_16m vector_loaded throughput_loaded_short acq_target \
  ca_one_channel_16m wide_index_wrap_47 all64_random_updates negative_doppler_wrap \
  loop_negative_doppler real_if_track pps_edges loop_configs itf_restart acq_reader_load \
  itf_apply_traffic refused_reasons irq_w1c index_wrap_acq gain_dc_all64 axi_errors \
  loop_coherent_rule loop_delay_stop_edge loop_all64 acq_overrun acq_gps_detect cancel_pending \
  acq_refusals wide_itf_wrap loop_phase_lock acq_abort_break acq_sizes acq_cache itf_notch_clamp \
  acq_noise_only acq_strong_4096 generation_restart power_on_reset_order acq_noncoherent2 \
  loop_min_delay_all64 wide_short_cycle itf_cw_track loop_ss_after_reset itf_time_pps \
  start_old_margin wide_loop start_limits acq_reader_overrun itf_apply_traffic_16m \
  start_stop_every_lane takeover_random start_window takeover_latch acq_start_step loop_catch_up \
  index_wrap_loop index_wrap_loop_catch_up wide_mixed_load throughput_short wide_starts_ahead \
  wide_itf two_updates_one_block ring_end_bursts \
  acq_memory_code wide_epoch wide_track index_wrap_track itf_pulses epoch_not_ahead itf_moving_tone \
  itf_two_tones wide_epoch_real_if wide_index_wrap epoch_settings_random vector_commit_far epoch_far_ahead \
  meas_overrun itf_registers \
  itf_blank_index quiesce_resume sched_through_limits wide_rate_refused meas_ring_errors wide_absent \
  watermark_irq time_mark_16m time_mark time_mark_lost acq_late_end prime_cancel_burst \
  epoch_break_record_held epoch_reenable_open epoch_settings_same_block
TOP_ORDER := $(foreach name,$(TOP_LONGEST),$(filter %.$(name),$(TOP_TESTS))) \
  $(filter-out $(foreach name,$(TOP_LONGEST),%.$(name)),$(TOP_TESTS))

# Loop engine cases, each a run of the loop harness (dv/loop) with --case <name>
LOOP_CASES := jitter_30_d02_coherent jitter_30_d1_coherent jitter_36_d02_coherent \
  jitter_36_d1_coherent jitter_30_d02_noncoherent jitter_30_d1_noncoherent \
  jitter_36_d02_noncoherent jitter_36_d1_noncoherent random reset search reset_search \
  vector_random vector_wide_slope vector_track vector_blockage vector_weak

HARNESSES := $(foreach build,$(BUILDS),build/tb/$(build)/harness.status) build/loop/harness.status \
  $(sort $(foreach test,$(PLAIN_TOPS),build/tb/$(firstword $(subst ., ,$(test)))-plain/harness.status))
RESULTS := $(foreach test,$(TOP_ORDER),build/top/$(test).result) \
  $(foreach case,$(LOOP_CASES),build/loop/$(case).result) \
  $(foreach test,$(UNIT_TESTS),build/$(test)/verilator.result) \
  $(foreach test,$(SIM_TESTS),build/$(test)/sim.result) \
  build/model/test_model.result build/model/test_acq.result build/model/acq_numpy.result \
  build/gen/test_geometry.result build/top/itf_latency_builds.result

.PHONY: all ci lint lint-common elab test test-minimal-all throughput-full coverage choose-coverage-runs formal formal-sim synth pnr gate-test mutants mutants-ci \
  format run-model run-geometry run-acq-model acq-numpy acq-coherent10 acq-sensitivity loop-lowest-rate itf-blank-saturation FORCE
.PRECIOUS: build/%/tb build/%/build.status
.SECONDEXPANSION:

all: lint elab test

# CI
# Lint, elab, test, coverage, formal and the mutants form one graph. The coverage report reads the
# data of the test runs, so nothing is built twice. Every step runs to its end even after a
# failure, the reports follow in that order, and the last line counts the steps.
#
# Make starts every target whose prerequisites are ready before it comes back to those that
# waited on one, so the proofs and the mutants are held behind the top-level harnesses too.
# Otherwise they take every job slot while the harnesses compile, and the long top-level tests
# start last. Once the harnesses are built the waiting targets start in the order of the list:
# the ten longest top-level tests, the proofs, the other tests, the mutants. The equivalence
# proofs of the surviving mutant rows wait for nothing and come first, because they need no
# harness and fill the cores while the harnesses compile.
CI_AFTER := $(if $(filter ci,$(MAKECMDGOALS)),$(filter build/tb/%,$(HARNESSES)))
CI_FIRST := $(wordlist 1,10,$(RESULTS))
ci: $(HARNESSES) build/ci/lint.status build/ci/elab.status $$(MUTANT_PROOFS) $(CI_FIRST) \
  $$(FORMAL_RESULTS) $(filter-out $(CI_FIRST),$(RESULTS)) $$(FORMAL_SIM_RESULTS) $$(MUTANT_OUTCOMES_CI)
	@passed=0; failed=0; summary=""; \
	for step in lint elab; do \
	  cat build/ci/$$step.log; \
	  if [ "$$(cat build/ci/$$step.status)" = ok ]; then summary="$$summary $$step:ok"; passed=$$((passed + 1)); \
	  else summary="$$summary $$step:FAILED"; failed=$$((failed + 1)); fi; \
	done; \
	if $(test_report); then summary="$$summary test:ok"; passed=$$((passed + 1)); \
	else summary="$$summary test:FAILED"; failed=$$((failed + 1)); fi; \
	if $(coverage_report); then summary="$$summary coverage:ok"; passed=$$((passed + 1)); \
	else summary="$$summary coverage:FAILED"; failed=$$((failed + 1)); fi; \
	if $(formal_report); then summary="$$summary formal:ok"; passed=$$((passed + 1)); \
	else summary="$$summary formal:FAILED"; failed=$$((failed + 1)); fi; \
	if $(mutants_ci_report); then summary="$$summary mutants-ci:ok"; passed=$$((passed + 1)); \
	else summary="$$summary mutants-ci:FAILED"; failed=$$((failed + 1)); fi; \
	echo "ci:$$summary"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

build/ci/%.status: FORCE
	@mkdir -p $(@D)
	@if $(MAKE) --no-print-directory $* > $(@D)/$*.log 2>&1; then echo ok > $@; else echo FAILED > $@; fi

# LINT
check-top-%:
	@grep -qs 'chb_top\.sv' $(FILES_$*) \
	  || { echo "$(TOP) is not in $(FILES_$*) yet, so the $* build cannot be checked"; exit 1; }

lint: $(foreach build,$(BUILDS),lint-verilator-$(build) lint-slang-$(build)) lint-common

lint-verilator-%: check-top-%
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(PARAMS_$*) rtl/lint/verilator.vlt -f $(FILES_$*)

lint-slang-%: check-top-%
	$(SLANG) --quiet --top $(TOP) $(PARAMS_$*) -Weverything -Werror -f rtl/lint/slang.f -f $(FILES_$*)

# Every wrapper alone, then the RAM wrappers on the ASAP7 macros at shapes (module.depth.width)
# that pick each macro.
COMMON_FILES := $(sort $(wildcard rtl/common/*.sv))
COMMON_MODULES := $(basename $(notdir $(COMMON_FILES)))
MACRO_FILES := $(shell cat syn/models/models.f 2>/dev/null)
MACRO_SHAPES := chb_ram_sp.64.512 chb_ram_sp.128.64 chb_ram_sp.256.32 chb_ram_sp.256.256 \
  chb_ram_sp.2048.39 chb_ram_sp.256.64 chb_ram_sp.256.128 chb_ram_sp.1024.8 chb_ram_sp.2560.128 \
  chb_ram_1r1w.32.200 chb_ram_1r1w.64.128 chb_ram_1r1w.128.64 chb_ram_1r1w.600.300

shape_word = $(word $(2),$(subst ., ,$(1)))
shape_args = -GDEPTH=$(call shape_word,$(1),2) -GWIDTH=$(call shape_word,$(1),3) -DCHB_ASAP7_MACROS

lint-common: $(addprefix lint-common-,$(COMMON_MODULES)) $(addprefix lint-macros-,$(MACRO_SHAPES)) \
  elab-common
	@echo "lint-common: every wrapper is clean"

lint-common-%:
	$(VERILATOR) --lint-only -Wall --top-module $* rtl/lint/verilator.vlt $(COMMON_FILES)
	$(SLANG) --quiet --top $* -Weverything -Werror -f rtl/lint/slang.f $(COMMON_FILES)

lint-macros-%:
	$(VERILATOR) --lint-only -Wall --top-module $(call shape_word,$*,1) $(call shape_args,$*) \
	  rtl/lint/verilator.vlt $(COMMON_FILES) $(MACRO_FILES)
	$(SLANG) --quiet --top $(call shape_word,$*,1) $(call shape_args,$*) -Weverything -Werror \
	  -f rtl/lint/slang.f $(COMMON_FILES) $(MACRO_FILES)

# UNIT TESTS
# The list may hold options (words that start with - or +) beside the files.
unit_sources = $(filter-out -% +%,$(shell sed -e 's://.*::' $(1) 2>/dev/null))

build-%: build/%/tb ;

# The cover points import the package, so a testbench without it is built without them.
unit_cover = $(if $(filter rtl/chb_pkg.sv,$(call unit_sources,dv/unit/$(1).f)),$(COVER_POINTS))

# A unit testbench runs for seconds, so its C++ is compiled at -O1, which takes half the time of
# the default optimization and ran the correlator testbench as fast. The coverage table stays at -O0.
UNIT_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
# These testbenches run for a few seconds, so their own C++ is compiled at -O0, which halves their
# build and costs less run time than it saves. The shared runtime stays at -O1.
UNIT_OPT_O0 := tb_fft tb_det tb_host tb_code
unit_opt = $(if $(filter $(1),$(UNIT_OPT_O0)),OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0,$(UNIT_OPT))

UNIT_VERILATOR_FLAGS := --cc --exe --main --timing --assert -Wno-fatal --timescale $(TIMESCALE) \
  --x-assign unique --x-initial unique $(COVERAGE_FLAGS) --top-module tb

# The Verilator runtime objects are the same for every unit testbench, so they are compiled once,
# from the makefile of an empty testbench with one delay (without one the runtime is built without
# timing), and each testbench links them in place of its own.
UNIT_RUNTIME := build/unit-runtime

$(UNIT_RUNTIME)/flags: FORCE
	@mkdir -p $(@D)
	@echo '$(UNIT_VERILATOR_FLAGS) $(UNIT_OPT)' | cmp -s - $@ || echo '$(UNIT_VERILATOR_FLAGS) $(UNIT_OPT)' > $@

# A failed build leaves no objects, so every testbench fails to link and names the missing
# symbols, and the flags are removed so that the next make tries again.
$(UNIT_RUNTIME)/runtime.status: $(UNIT_RUNTIME)/flags
	@rm -f $(@D)/*.o
	@printf 'module tb;\n  initial #1 $$finish;\nendmodule\n' > $(@D)/tb.sv
	@if { $(VERILATOR) $(UNIT_VERILATOR_FLAGS) $(@D)/tb.sv --Mdir $(@D) -o tb \
	  && $(MAKE) -C $(@D) -f Vtb.mk $(UNIT_OPT) --eval '.SECONDEXPANSION:' \
	    --eval 'runtime: $$$$(VK_GLOBAL_OBJS)' runtime; } > $(@D)/build.log 2>&1; \
	  then echo ok > $@; else rm -f $(@D)/*.o $<; echo failed > $@; fi

# Verilator writes its C++ into gen, and only the files that changed are copied into obj. A
# mutant's copy of the tree starts from this obj, so it compiles only what the mutant changed.
# Under a parallel make the compile takes its jobs from that make.
build/%/tb: dv/unit/%.f $$(call unit_sources,dv/unit/$$*.f) $(COVER_POINTS) $(UNIT_RUNTIME)/runtime.status
	@mkdir -p $(@D)/obj
	@{ $(VERILATOR) $(UNIT_VERILATOR_FLAGS) -f $< $(call unit_cover,$*) --Mdir $(@D)/gen -o ../tb \
	  && for file in $(@D)/gen/*.cpp $(@D)/gen/*.h $(@D)/gen/*.mk; do \
	    cmp -s $$file $(@D)/obj/$$(basename $$file) || cp $$file $(@D)/obj/ || exit 1; \
	  done \
	  && $(MAKE) -C $(@D)/obj -f Vtb.mk $(call unit_opt,$*) VM_GLOBAL_FAST= VM_GLOBAL_SLOW= \
	    USER_LDLIBS="$$(echo $(CURDIR)/$(UNIT_RUNTIME)/*.o)" $(if $(filter -j%,$(MAKEFLAGS)),,-j$(VERILATOR_JOBS)); } \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; echo "$*: build failed"; exit 1; }

# The runtime is built here, before the builds of the testbenches, which run side by side.
build/%/build.status: FORCE | $(UNIT_RUNTIME)/runtime.status
	@mkdir -p $(@D)
	@if $(MAKE) --no-print-directory build/$*/tb > $(@D)/build.out 2>&1; \
	  then echo ok > $@; else echo failed > $@; fi

run-%: build/%/tb FORCE
	@rm -f build/$*/verilator.dat
	@$< +verilator+rand+reset+2 +verilator+seed+$(SEED) +verilator+coverage+file+build/$*/verilator.dat \
	  > build/$*/run.log 2>&1 \
	  && grep -qx PASS build/$*/run.log \
	  || { tail -20 build/$*/run.log; echo "$*: FAIL (build/$*/run.log)"; exit 1; }
	@echo "$*: PASS"

build/%/verilator.result: FORCE | build/%/build.status
	@mkdir -p $(@D)
	@if $(MAKE) --no-print-directory run-$* > $(@D)/verilator.out 2>&1; \
	  then echo PASS > $@; else echo FAIL > $@; fi

build/%/sim.result: FORCE
	@mkdir -p $(@D)
	@if $(MAKE) --no-print-directory sim-$* > $(@D)/sim.out 2>&1; \
	  then echo PASS > $@; else echo FAIL > $@; fi

# TOP-LEVEL TESTS
top_build = $(firstword $(subst ., ,$(1)))
top_test = $(word 2,$(subst ., ,$(1)))

build/tb/%/harness.status: FORCE
	@mkdir -p $(@D)
	@if $(MAKE) --no-print-directory -f dv/tb/tb.mk TB_BUILD=$* build > $(@D)/harness.out 2>&1; \
	  then echo ok > $@; else echo failed > $@; fi

# The same harness without the coverage counters, which run about 2.7 times as fast. The default
# build's is compiled again from the profile of four short runs (dv/tb/tb.mk). That costs the
# profile runs and a second compile of the design's fast code, about 500 CPU seconds in all, which
# its 133 runs repay (doc/verification.rst). The minimal build's 26 runs would not.
PLAIN_PROFILE_default := 1

build/tb/%-plain/harness.status: FORCE
	@mkdir -p $(@D)
	@if $(MAKE) --no-print-directory -f dv/tb/tb.mk TB_BUILD=$* TB_DIR=$(@D) TB_COVERAGE= \
	  TB_PROFILE=$(PLAIN_PROFILE_$*) build > $(@D)/harness.out 2>&1; \
	  then echo ok > $@; else echo failed > $@; fi

top_harness = build/tb/$(call top_build,$(1))$(if $(filter $(1),$(PLAIN_TOPS)),-plain)

build/top/%.result: FORCE | $$(call top_harness,$$*)/harness.status
	@mkdir -p $(@D)
	@rm -f build/top/$*.dat
	@harness=$(call top_harness,$*); \
	if [ "$$(cat $$harness/harness.status)" = ok ] \
	  && $$harness/tb_top $(or $(TOP_ARGS_$(call top_test,$*)),--test $(call top_test,$*)) \
	  $(if $(filter $*,$(PLAIN_TOPS)),,--coverage-file build/top/$*.dat) > build/top/$*.log 2>&1; \
	  then echo PASS > $@; else echo FAIL > $@; fi

# The default build with its interference unit in pass-through and the minimal build, which has
# none, must write the same records for the same sky.
build/top/itf_latency_builds.result: build/top/default.itf_latency.result build/top/minimal.itf_latency.result
	@first=$$(grep -o 'records digest [0-9a-f]*' build/top/default.itf_latency.log); \
	second=$$(grep -o 'records digest [0-9a-f]*' build/top/minimal.itf_latency.log); \
	if [ -n "$$first" ] && [ "$$first" = "$$second" ]; then echo PASS > $@; \
	else echo "FAIL default '$$first', minimal '$$second'" > $@; fi

# The throughput target's full 20 ms of 64 channels, with acquisition, epochs and in the
# default build the loop engine and the interference unit at work, takes 6 to 14 minutes in
# each build, so it runs outside CI. Under make -j2 the two builds run side by side.
THROUGHPUT_FULL := $(addprefix throughput-full-,$(BUILDS))
.PHONY: $(THROUGHPUT_FULL)

throughput-full: $(THROUGHPUT_FULL)

$(THROUGHPUT_FULL): throughput-full-%: build/tb/%/harness.status
	@mkdir -p build/top
	@build/tb/$*/tb_top --test throughput_loaded --length-ms 20 > build/top/$*.throughput_full.log 2>&1; \
	  status=$$?; sed 's/^/$*: /' build/top/$*.throughput_full.log; exit $$status

# The mixed load of the wide stream for 20 ms, default build only
throughput-full: throughput-full-wide
.PHONY: throughput-full-wide
throughput-full-wide: build/tb/default/harness.status
	@mkdir -p build/top
	@build/tb/default/tb_top --test wide_mixed_load --length-ms 20 > build/top/default.throughput_full_wide.log 2>&1; \
	  status=$$?; sed 's/^/wide: /' build/top/default.throughput_full_wide.log; exit $$status

# The loop test at the lowest sample rate with the longest loop delay simulates 36 ms, about
# 11 minutes, so it runs outside CI too.
loop-lowest-rate: build/tb/default/harness.status
	build/tb/default/tb_top --test loop_lowest_rate --smp-ps 244378

# Coherent integration over 10 periods reads 10 ms of samples per capture, and confirmed 3 of 5
# it runs four such captures, so both stay outside CI as well.
acq-coherent10: build/tb/default/harness.status
	build/tb/default/tb_top --test acq_coherent10
	build/tb/default/tb_top --test acq_coherent10_confirm
	build/tb/default/tb_top --test acq_threshold_wide

# Detection and false-alarm rates of the model over fixed seeds, against the square-law
# detector's theory, then the threshold and C/N0 of l5_acq from searches of its own setting and
# the false alarm of wide_acq. The two parts take about 5 and 12 minutes of two cores, so they
# run outside CI.
ACQ_SENSITIVITY_TRIALS ?= 200
ACQ_SENSITIVITY_L5_TRIALS ?= 2000
acq-sensitivity: build/model/test_acq
	$< --sensitivity $(ACQ_SENSITIVITY_TRIALS)
	$< --sensitivity-l5 $(ACQ_SENSITIVITY_L5_TRIALS)

# The blank count of the interference unit saturates after 2^32 blanked samples, about 36
# minutes at the unit alone, so this run stays outside CI too.
ITF_SATURATE_RTL = $(filter-out dv/unit/tb_itf.sv,$(call unit_sources,dv/unit/tb_itf.f))

build/tb_itf_saturate/tb: dv/unit/tb_itf_saturate.sv dv/unit/tb_itf_saturate.cpp $$(ITF_SATURATE_RTL)
	@mkdir -p $(@D)
	@$(VERILATOR) --cc --exe --build -O3 -Wno-fatal -Wno-lint -Wno-style --top-module tb_itf_saturate \
	  $(ITF_SATURATE_RTL) dv/unit/tb_itf_saturate.sv --Mdir $(@D)/obj -o $(CURDIR)/$@ \
	  $(CURDIR)/dv/unit/tb_itf_saturate.cpp $(if $(filter -j%,$(MAKEFLAGS)),,-j $(VERILATOR_JOBS)) \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; echo "tb_itf_saturate: build failed"; exit 1; }

itf-blank-saturation: build/tb_itf_saturate/tb
	@build/tb_itf_saturate/tb > build/tb_itf_saturate/run.log 2>&1 && grep -qx PASS build/tb_itf_saturate/run.log \
	  || { tail -20 build/tb_itf_saturate/run.log; echo "tb_itf_saturate: FAIL"; exit 1; }
	@tail -2 build/tb_itf_saturate/run.log

# LOOP HARNESS
# The loop engine alone under Verilator, closed through correlator sums drawn at a set C/N0.
LOOP_RTL = $(filter rtl/chb_pkg.sv rtl/common/% rtl/chb_loop%,$(shell cat $(FILES_default) 2>/dev/null))
LOOP_SRCS := $(wildcard dv/loop/*.cpp) dv/model/chb_loop.cpp dv/model/chb_rec.cpp dv/gen/sky.cpp
LOOP_OPT := OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2

build/loop/tb_loop: dv/loop/tb_loop.sv $$(LOOP_RTL) $(LOOP_SRCS) $(wildcard dv/loop/*.h dv/model/*.h dv/gen/*.h)
	@mkdir -p $(@D)/obj
	@{ $(VERILATOR) --cc --exe -O2 --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique \
	    --x-initial unique $(COVERAGE_FLAGS) --top-module tb_loop $(LOOP_RTL) dv/loop/tb_loop.sv \
	    -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/loop -I$(CURDIR)/dv/gen" --Mdir $(@D)/gen \
	    -o ../tb_loop $(addprefix $(CURDIR)/,$(LOOP_SRCS)) \
	  && for file in $(@D)/gen/*.cpp $(@D)/gen/*.h $(@D)/gen/*.mk; do \
	    cmp -s $$file $(@D)/obj/$$(basename $$file) || cp $$file $(@D)/obj/ || exit 1; \
	  done \
	  && $(MAKE) -C $(@D)/obj -f Vtb_loop.mk $(LOOP_OPT) $(if $(filter -j%,$(MAKEFLAGS)),,-j$(VERILATOR_JOBS)); } \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; echo "loop harness: build failed"; exit 1; }

build/loop/harness.status: FORCE
	@mkdir -p $(@D)
	@if $(MAKE) --no-print-directory build/loop/tb_loop > $(@D)/harness.out 2>&1; \
	  then echo ok > $@; else echo failed > $@; fi

# The loop engine's unit test for the mutants: the random case, checked against the model.
build-loop: build/loop/tb_loop ;

run-loop: build/loop/tb_loop FORCE
	@build/loop/tb_loop --case random +verilator+coverage+file+build/loop/run.dat > build/loop/run.log 2>&1 \
	  || { tail -20 build/loop/run.log; echo "loop: FAIL (build/loop/run.log)"; exit 1; }
	@echo "loop: PASS"

build/loop/build.status: FORCE | build/loop/harness.status
	@cp build/loop/harness.status $@

build/loop/%.result: FORCE | build/loop/harness.status
	@rm -f build/loop/$*.dat
	@if [ "$$(cat build/loop/harness.status)" = ok ] \
	  && build/loop/tb_loop --case $* +verilator+coverage+file+build/loop/$*.dat > build/loop/$*.log 2>&1; \
	  then echo PASS > $@; else echo FAIL > $@; fi

# MODEL SELF-TEST
# The model's sources are compiled once for both self-tests.
MODEL_OBJS := $(patsubst %.cpp,build/model/obj/%.o,$(notdir $(wildcard dv/model/chb_*.cpp) dv/gen/siggen.cpp dv/gen/sky.cpp))
MODEL_CXX := g++ -std=c++17 -O2 -Wall -Wextra

build/model/obj/%.o: dv/model/%.cpp $(wildcard dv/model/*.h dv/gen/*.h)
	@mkdir -p $(@D)
	$(MODEL_CXX) -c -o $@ $<

build/model/obj/%.o: dv/gen/%.cpp $(wildcard dv/model/*.h dv/gen/*.h)
	@mkdir -p $(@D)
	$(MODEL_CXX) -c -o $@ $<

# It prints its own count and exits 1 on a failure.
build/model/test_model: dv/model/test_model.cpp $(MODEL_OBJS)
	$(MODEL_CXX) -o $@ $^

run-model: build/model/test_model
	@$< > build/model/run.log 2>&1 \
	  && tail -n 1 build/model/run.log | grep -qE '^[1-9][0-9]* passed, 0 failed$$' \
	  || { tail -20 build/model/run.log; echo "model: FAIL (build/model/run.log)"; exit 1; }
	@echo "model: PASS"

build/model/test_model.result: FORCE
	@mkdir -p $(@D)
	@if $(MAKE) --no-print-directory run-model > $(@D)/test_model.out 2>&1; \
	  then echo PASS > $@; else echo FAIL > $@; fi

# The trajectory mode of the generator against differences of its own truth, in about a second.
build/gen/test_geometry: dv/gen/test_geometry.cpp dv/gen/sky.cpp dv/gen/siggen.cpp $(wildcard dv/gen/*.h)
	@mkdir -p $(@D)
	$(MODEL_CXX) -o $@ $(filter %.cpp,$^)

run-geometry: build/gen/test_geometry
	@$< > build/gen/run.log 2>&1 \
	  && tail -n 1 build/gen/run.log | grep -qE '^[1-9][0-9]* passed, 0 failed$$' \
	  || { tail -20 build/gen/run.log; echo "geometry: FAIL (build/gen/run.log)"; exit 1; }
	@echo "geometry: PASS"

build/gen/test_geometry.result: FORCE
	@mkdir -p $(@D)
	@if $(MAKE) --no-print-directory run-geometry > $(@D)/test_geometry.out 2>&1; \
	  then echo PASS > $@; else echo FAIL > $@; fi

# The acquisition self-test also writes the surfaces of a few searches, which NumPy's FFT then
# checks in floating point.
build/model/test_acq: dv/model/test_acq.cpp $(MODEL_OBJS)
	$(MODEL_CXX) -o $@ $^

run-acq-model: build/model/test_acq
	@rm -rf build/model/acq_surfaces && mkdir -p build/model/acq_surfaces
	@$< build/model/acq_surfaces > build/model/acq_run.log 2>&1 \
	  && tail -n 1 build/model/acq_run.log | grep -qE '^[1-9][0-9]* passed, 0 failed$$' \
	  || { tail -20 build/model/acq_run.log; echo "acquisition model: FAIL (build/model/acq_run.log)"; exit 1; }
	@echo "acquisition model: PASS"

# The surfaces are checked even when a self-test check fails, whose verdict stays in test_acq.result.
acq-numpy: build/model/test_acq
	@$(MAKE) --no-print-directory run-acq-model || echo "acquisition model failed, surfaces checked all the same"
	@python3 dv/model/check_acq_numpy.py build/model/acq_surfaces > build/model/acq_numpy.log 2>&1 \
	  || { cat build/model/acq_numpy.log; echo "acquisition surfaces: FAIL"; exit 1; }
	@cat build/model/acq_numpy.log

build/model/test_acq.result: FORCE
	@mkdir -p $(@D)
	@if $(MAKE) --no-print-directory run-acq-model > $(@D)/test_acq.out 2>&1; \
	  then echo PASS > $@; else echo FAIL > $@; fi

# In CI the check reads the surfaces that the run of test_acq.result wrote.
build/model/acq_numpy.result: build/model/test_acq.result
	@if python3 dv/model/check_acq_numpy.py build/model/acq_surfaces > $(@D)/acq_numpy.log 2>&1; \
	  then echo PASS > $@; else echo FAIL > $@; fi

# SUMMARY
# Tests that fail and are listed as known issues in README.rst, by result name
# (top/<build>.<test>). They still run, and their outcome is printed, but a failure of one of
# them does not fail the target.
KNOWN_FAILING :=

test_report = ( passed=0; failed=0; known=0; \
  for result in $(RESULTS); do \
    name=$${result\#build/}; name=$${name%.result}; \
    if [ "$$(cat $$result 2>/dev/null)" = PASS ]; then passed=$$((passed + 1)); echo "PASS $$name"; \
    elif echo " $(KNOWN_FAILING) " | grep -q " $$name "; then known=$$((known + 1)); \
      echo "FAIL $$name, a known issue (logs in $$(dirname $$result))"; \
    else failed=$$((failed + 1)); echo "FAIL $$name (logs in $$(dirname $$result))"; fi; \
  done; \
  [ $$known -eq 0 ] || echo "$$known known issues failed, listed in README.rst"; \
  echo "$$passed passed, $$failed failed"; \
  [ $$failed -eq 0 ] && [ $$passed -gt 0 ] )

test: $(RESULTS)
	@$(test_report)

# Every top-level test of both builds in the minimal build too (outside CI)
MINIMAL_ALL := $(foreach name,$(filter-out $(TOP_NAMES_minimal),$(TOP_NAMES)),build/top/minimal.$(name).result)

test-minimal-all: RESULTS = $(MINIMAL_ALL)
test-minimal-all: $(MINIMAL_ALL)
	@$(test_report)

format:
	$(VERIBLE_FORMAT) --inplace $(shell find rtl -name '*.sv')

# MUTANTS
# dv/mutants/mutants.tsv lists deliberate one-line test bugs. Each runs on a copy of the tree
# against its unit test, after that test's own build, whose objects the copy starts from. A
# unit's rows join CI once its own tests pass.
MUTANT_UNITS_CI := fe buf time host code corr sched acq fft det itf loop

MUTANT_ROWS := $(shell awk -F '\t' '!/^\#/ && $$1 != "id" {print $$1 ":" $$2 ":" $$8}' \
  dv/mutants/mutants.tsv)
row_field = $(word $(2),$(subst :, ,$(1)))
mutant_test = $(call row_field,$(filter $(1):%,$(MUTANT_ROWS)),3)
MUTANT_OUTCOMES := $(foreach row,$(MUTANT_ROWS),build/mutants/$(call row_field,$(row),1).outcome)
MUTANT_OUTCOMES_CI := $(foreach row,$(MUTANT_ROWS),$(if $(filter $(call row_field,$(row),2),\
  $(MUTANT_UNITS_CI)),build/mutants/$(call row_field,$(row),1).outcome))

mutants_ci_report = python3 dv/mutants/run.py --report --units $(MUTANT_UNITS_CI)

# Survivors proved equivalent rather than caught by a test
MUTANT_EQUIV := $(shell awk -F '\t' '/^M/ {print $$1}' dv/mutants/equivalent.tsv)
MUTANT_PROOFS := $(foreach id,$(MUTANT_EQUIV),build/mutants/$(id).equiv)

build/mutants/%.equiv: FORCE
	@mkdir -p $(@D)
	@python3 dv/mutants/equiv.py $* --outcome $@ || echo "crashed in equiv.py" > $@

# A row of a unit testbench runs that testbench in the simulator, which compiles the copy in
# seconds (sim-elab-<test> tells a build error from a kill). A row of the loop engine runs the
# loop harness under Verilator from the objects of its own build.
mutant-build-loop: build-loop ;
mutant-run-loop: run-loop ;
mutant-build-%: FORCE
	@$(MAKE) --no-print-directory sim-elab-$*

mutant-run-%: FORCE
	@$(MAKE) --no-print-directory sim-$*

build/mutants/%.outcome: FORCE | $$(if $$(filter loop,$$(call mutant_test,$$*)),build/loop/harness.status) $(CI_AFTER)
	+@python3 dv/mutants/run.py --ids $* --outcome $@ || echo "crashed in run.py" > $@

mutants: $(MUTANT_OUTCOMES) $(MUTANT_PROOFS)
	@python3 dv/mutants/run.py --report

mutants-ci: $(MUTANT_OUTCOMES_CI) $(MUTANT_PROOFS)
	@$(mutants_ci_report)


# FORMAL
# Every dv/formal/<name>.sby runs with its tasks in build/formal, and any result but PASS fails.
# The same properties then run as concurrent assertions in the simulator, once on each seed of
# FORMAL_SIM_SEEDS (build/formal/sim.<seed>.result), and every seed must pass.
SBY ?= sby
FORMAL_PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_RESULTS := $(addprefix build/formal/,$(addsuffix .result,$(FORMAL_PROOFS)))
FORMAL_SIM_SEEDS := 1 2 3
FORMAL_SIM_RESULTS := $(foreach seed,$(FORMAL_SIM_SEEDS),build/formal/sim.$(seed).result)

build/formal/%.result: dv/formal/%.sby FORCE | $(CI_AFTER)
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	$(SBY) -f --prefix build/formal/$* $< > build/formal/$*.log 2>&1; status=$$?; \
	done_lines=$$(grep -c 'DONE (' build/formal/$*.log); \
	passed=$$(grep -c 'DONE (PASS, rc=0)' build/formal/$*.log); \
	if [ $$status -eq 0 ] && [ $$done_lines -gt 0 ] && [ $$passed -eq $$done_lines ]; \
	  then result=PASS; else result=FAIL; fi; \
	echo "$$result $$(( $$(date +%s) - start )) s" > $@

formal_report = ( failed=0; \
  for result in $(FORMAL_RESULTS) $(FORMAL_SIM_RESULTS); do \
    echo "$$(cat $$result 2>/dev/null || echo 'FAIL no result') $${result%.result}"; \
    grep -qs '^PASS' $$result || failed=$$((failed + 1)); \
  done; \
  [ $$failed -eq 0 ] || echo "formal: $$failed failed (logs in build/formal)"; \
  [ $$failed -eq 0 ] )

formal: $(FORMAL_RESULTS) $(FORMAL_SIM_RESULTS)
	@$(formal_report)

# Other seeds: make formal-sim FORMAL_SIM_SEEDS="4 5 6"
formal-sim: $(FORMAL_SIM_RESULTS)
	@status=0; \
	for result in $^; do echo "$$(cat $$result) $${result%.result}"; grep -q '^PASS' $$result || status=1; done; \
	exit $$status

# PLACE AND ROUTE
# Every unit of the default build is laid out alone from syn/config.mk and syn/pnr.sdc, one after
# the other (make pnr), or one unit (make pnr UNIT=chb_time). syn/pnr_check.py then reads the
# reports of each and prints the table, and any miss fails the target. Without UNIT the whole
# default build is synthesized too, and its netlist runs the gate-level tests of make gate-test.
PNR_UNITS := chb_fe chb_buf chb_time chb_host chb_code chb_sched chb_corr chb_itf chb_itf_wide \
  chb_acq chb_det chb_loop chb_fft
# The front end is laid out without its interference filters, which are units of their own: one
# sample a clock on each main stream and two on the wide stream.
PNR_PARAMS_chb_fe := -GNUM_STREAMS=2 -GHAS_ITF=0 -GHAS_WIDE=1
PNR_TOP_chb_itf_wide := chb_itf
PNR_PARAMS_chb_itf_wide := -GSAMPLES=2
# The interference units run on the sample clock, so their i_clk is timed as that clock.
pnr-unit-chb_itf pnr-unit-chb_itf_wide: export PNR_SAMPLE_UNIT := 1
# The loop engine's input hold ends need more buffers than fit the repair's setup limit.
pnr-unit-chb_loop: export PNR_HOLD_TAKES_SETUP := 1
PNR_PARAMS_chb_buf := -GNUM_STREAMS=2 -GHAS_WIDE=1
PNR_PARAMS_chb_acq := -GNUM_STREAMS=2 -GHAS_WIDE=1
PNR_PARAMS_chb_host := -GNUM_STREAMS=2 -GHAS_ITF=1 -GHAS_LOOP=1 -GHAS_WIDE=1
PNR_CLOCKS_chb_fe := i_core_clk i_smp_clk
PNR_CLOCKS_chb_time := i_core_clk i_smp_clk
PNR_RUN := $(or $(UNIT),$(PNR_UNITS))

pnr:
	@for unit in $(PNR_RUN); do $(MAKE) --no-print-directory pnr-unit-$$unit; done
	@status=0; \
	python3 syn/pnr_check.py $(addprefix build/pnr/,$(PNR_RUN)) || status=1; \
	$(if $(UNIT),,$(MAKE) --no-print-directory synth || status=1; \
	  $(MAKE) --no-print-directory gate-test || status=1;) \
	exit $$status

# GATE-LEVEL CELL MODELS
# The top-level harness runs the default netlist (make gate-test) on cell models that Yosys
# writes from the Liberty functions of the slow corner, one assignment or register a cell, and on
# the macro and clock gate models of syn/models. Yosys writes no model of the clock gate cell.
YOSYS ?= yosys
GATE_NETLIST := build/synth/default/$(TOP).v
GATE_CELLS := build/gate/cells.v
# Top-level tests on the netlist. wide_rate_refused is the shortest test that runs wide channels.
GATE_TOP_TEST := watermark_irq wide_rate_refused

$(GATE_CELLS): syn/asap7.mk
	@mkdir -p $(@D)
	$(YOSYS) -q -p '$(foreach lib,$(ASAP7_SLOW_LIBS),read_liberty -ignore_miss_func $(lib);) write_verilog -noattr $@'

# COVERAGE
# Line and branch coverage of the RTL and the cover points of dv/cover, read from the data that
# the runs of make test write, with the exclusions of dv/coverage/exclusions.tsv. A top-level
# run counts for its own build, a unit or loop harness run for both.
COVERAGE_UNIT_DATA := $(foreach test,$(UNIT_TESTS),build/$(test)/verilator.dat) \
  $(foreach case,$(LOOP_CASES),build/loop/$(case).dat)
coverage_tops = $(foreach test,$(filter-out $(PLAIN_TOPS),$(filter $(1).%,$(TOP_TESTS))),build/top/$(test).dat)
COVERAGE_RESULTS := $(foreach test,$(TOP_ORDER),build/top/$(test).result) \
  $(foreach case,$(LOOP_CASES),build/loop/$(case).result) \
  $(foreach test,$(UNIT_TESTS),build/$(test)/verilator.result)

# The wide stream's cover points cannot be reached in the minimal build, which has none.
COVER_ABSENT_minimal := wide_command_last_lane wide_epoch_first_run wide_overrun_main_kept_up \
  sched_wide_word_wrap

coverage_report = python3 dv/coverage/report.py --exclusions dv/coverage/exclusions.tsv \
  --cover $(COVER_POINTS) --out build/coverage --units $(COVERAGE_UNIT_DATA) \
  $(foreach build,$(BUILDS),--build $(build) $(call coverage_tops,$(build))) \
  $(foreach build,$(BUILDS),$(if $(COVER_ABSENT_$(build)),--absent $(build) $(COVER_ABSENT_$(build))))

coverage: $(HARNESSES) $(COVERAGE_RESULTS)
	@$(coverage_report)

# The runs that must count, from the data that make test wrote (see COUNTING_TOPS)
choose-coverage-runs:
	@python3 dv/coverage/choose_runs.py --exclusions dv/coverage/exclusions.tsv \
	  --units $(COVERAGE_UNIT_DATA) $(foreach build,$(BUILDS),--build $(build) $(call coverage_tops,$(build)))

FORCE:

include tools/flow.mk
