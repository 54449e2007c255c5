TB_BUILD ?= default
TB_DIR ?= build/tb/$(TB_BUILD)
TB_RTL_F ?= rtl/chb_$(TB_BUILD).f
TB_VERILATOR_FLAGS ?=
TB_COVERAGE ?= --coverage-line --coverage-user dv/cover/chb_cover.sv
VERILATOR ?= verilator
ROOT := $(abspath .)

ifeq ($(TB_BUILD),minimal)
TB_PARAMS := -GNUM_STREAMS=1 -GHAS_ITF=0 -GHAS_LOOP=0 -GHAS_WIDE=0
TB_STREAMS := 1
TB_HAS_WIDE ?= 0
else
TB_PARAMS := -GNUM_STREAMS=2 -GHAS_ITF=1 -GHAS_LOOP=1 -GHAS_WIDE=1
TB_STREAMS := 2
TB_HAS_WIDE ?= 1
endif

# The wide stream's pins are driven only once the top has them; until then both builds run
# without the wide stream, whatever TB_HAS_WIDE says. TB_WIDE_PORTS=0 forces them off.
TB_WIDE_PORTS ?= $(if $(shell grep -s -l 'i_wide_i' rtl/chb_top.sv),1,0)
ifeq ($(TB_WIDE_PORTS),1)
TB_PARAMS += -GHAS_WIDE=$(TB_HAS_WIDE)
else
override TB_HAS_WIDE := 0
endif

# The harness takes the synchronizer model of dv/sim in place of the RTL flop chain. It behaves
# as the RTL unless the run passes +chb_sync_jitter, which lets some changes resolve a cycle late.
TB_SYNC_MODEL := dv/sim/chb_sync_bit.sv
TB_SIM_F := $(TB_DIR)/rtl.f

# The index start of dv/sim is bound into the front end and the ring. With +chb_index_start=N (decimal, a
# multiple of 16 below 2^48) every run starts at sample index N, and without it at 0. The
# interference windows' parts go only into a build that has the units.
TB_INDEX_START := dv/sim/chb_index_start.sv dv/sim/chb_index_start_core.sv dv/sim/chb_index_start_ring.sv \
  $(if $(filter rtl/chb_itf.sv,$(shell cat $(TB_RTL_F) 2>/dev/null)),dv/sim/chb_index_start_itf.sv)

# A gate-level harness takes a synthesized netlist (TB_NETLIST) with its cell and macro models
# (TB_NETLIST_MODELS) in place of the RTL. The netlist has no parameters, and the synchronizer
# model and the cover points of dv/cover, which bind to RTL modules, are left out.
ifneq ($(TB_NETLIST),)
TB_SIM_F := $(TB_DIR)/netlist.f
TB_PARAMS :=
TB_COVERAGE :=
TB_SYNC_MODEL :=
TB_INDEX_START :=
TB_DESIGN_SRCS := $(TB_NETLIST_MODELS) $(TB_NETLIST)
else
TB_DESIGN_SRCS := $(TB_SYNC_MODEL) $(TB_INDEX_START) $(shell sed -e 's/^-[^ ]* //' -e '/^-/d' -e '/^\s*$$/d' -e '/^\/\//d' $(TB_RTL_F) 2>/dev/null)
endif

TB_SRCS := $(filter-out dv/model/test_%.cpp dv/gen/test_%.cpp,$(wildcard dv/tb/*.cpp) $(wildcard dv/model/*.cpp) $(wildcard dv/gen/*.cpp)) $(TB_EXTRA_SRCS)
TB_HDRS := $(wildcard dv/tb/*.h) $(wildcard dv/model/*.h) $(wildcard dv/gen/*.h) sw/include/chb_regs.h
# Under a parallel make the C++ compile takes its jobs from that make, so the two builds and
# the tests share the machine. Alone, it takes every core.
TB_BUILD_JOBS := $(if $(filter -j%,$(MAKEFLAGS)),,--build-jobs 0)
TB_MAKE_JOBS = $(if $(TB_BUILD_JOBS),-j$(patsubst 0,$(shell nproc),$(lastword $(TB_BUILD_JOBS))))

# Optimization levels go in OPT_FAST, OPT_SLOW and OPT_GLOBAL, never in the C flags, which come
# later on the compile line and would override them. The slow files hold the coverage table, which
# takes minutes per file above -O0 and runs once.
TB_OPT := OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2
TB_CFLAGS := -std=c++17 -Wall -Wextra -DTB_NUM_STREAMS=$(TB_STREAMS) -DTB_HAS_WIDE=$(TB_HAS_WIDE) \
  -DTB_WIDE_PORTS=$(TB_WIDE_PORTS) \
  -I$(ROOT)/dv/tb -I$(ROOT)/dv/model -I$(ROOT)/dv/gen -I$(ROOT)/sw/include

.PHONY: build test throughput-full FORCE
build: $(TB_DIR)/tb_top

ifneq ($(TB_NETLIST),)
$(TB_SIM_F): dv/tb/tb.mk
	@mkdir -p $(TB_DIR)
	printf '%s\n' $(TB_DESIGN_SRCS) > $@
else
$(TB_SIM_F): $(TB_RTL_F) dv/tb/tb.mk
	@mkdir -p $(TB_DIR)
	sed -e 's#^rtl/common/chb_sync_bit.sv$$#$(TB_SYNC_MODEL)#' $(TB_RTL_F) > $@
	@grep -qx '$(TB_SYNC_MODEL)' $@ || { echo "$(TB_RTL_F) has no rtl/common/chb_sync_bit.sv to replace"; exit 1; }
	printf '%s\n' $(TB_INDEX_START) >> $@
endif

TB_VERILATE = $(VERILATOR) --cc --exe --build $(TB_BUILD_JOBS) --verilate-jobs 0 -O2 --assert --x-assign unique \
  --x-initial unique --output-split 5000 --output-split-cfuncs 5000 \
  -Wno-fatal -Wno-lint -Wno-style -MAKEFLAGS "$(TB_OPT) $(2)" --top-module chb_top $(TB_PARAMS) -f $(TB_SIM_F) $(TB_COVERAGE) \
  -CFLAGS "$(TB_CFLAGS)" --Mdir $(TB_DIR)/obj -o $(ROOT)/$(TB_DIR)/$(1) \
  $(TB_VERILATOR_FLAGS) $(addprefix $(ROOT)/,$(TB_SRCS))

# PROFILE-GUIDED BUILD
# With TB_PROFILE=1 the harness is first built with GCC's profiling as tb_profile, which runs
# TB_PROFILE_RUNS and leaves its profile beside the objects, and tb_top is then compiled from that
# profile. Only the design's fast objects and the Verilator runtime take the profile flags
# (dv/tb/fast.mk), so the harness, model, generator and the slow objects are compiled once and kept
# for the second link, which runs the Verilator makefile again without verilating. A failed profile run is
# printed and the build goes on, because the same test also runs on its own and fails there. Each
# fast object that found no profile is printed too. The profile runs go side by side, and GCC's
# runtime merges their counts into each profile file under a lock.
TB_PROFILE ?=
TB_PROFILE_RUNS := "--test ca_one_channel --length-ms 1" "--test acq_noise_only" \
  "--test loop_min_delay_all64" "--test itf_cw_track"
TB_CLEAN_OBJECTS = rm -f $(TB_DIR)/obj/*.o $(TB_DIR)/obj/*.a $(TB_DIR)/obj/*.gch
TB_FAST_MAKEFLAGS = -f $(ROOT)/dv/tb/fast.mk TB_FAST_FLAGS=$(1)
TB_CLEAN_FAST = find $(TB_DIR)/obj -maxdepth 1 \( -name 'Vchb_top*.o' ! -name '*Slow*.o' \
  -o -name 'verilated*.o' -o -name '*.a' -o -name '*.fast.gch' \) -delete

# A change of TB_PROFILE alone rebuilds the harness from clean objects
$(TB_DIR)/profile.mode: FORCE
	@mkdir -p $(@D)
	@echo '$(TB_PROFILE)' | cmp -s - $@ || echo '$(TB_PROFILE)' > $@

$(TB_DIR)/tb_top: dv/tb/tb.mk $(TB_SRCS) $(TB_HDRS) $(TB_SIM_F) $(filter %.sv,$(TB_COVERAGE)) $(TB_DESIGN_SRCS) \
  $(TB_DIR)/profile.mode
	@mkdir -p $(TB_DIR)
ifeq ($(TB_PROFILE),1)
	rm -f $@ $(TB_DIR)/tb_profile $(TB_DIR)/profile.*.log $(TB_DIR)/obj/*.gcda
	$(TB_CLEAN_OBJECTS)
	+$(call TB_VERILATE,tb_top,$(call TB_FAST_MAKEFLAGS,-fprofile-generate)) -LDFLAGS -fprofile-generate \
	  > $(TB_DIR)/build.log 2>&1 || (tail -40 $(TB_DIR)/build.log; exit 1)
	mv $@ $(TB_DIR)/tb_profile
	@index=0; for run in $(TB_PROFILE_RUNS); do \
	  index=$$((index + 1)); \
	  { $(TB_DIR)/tb_profile $$run > $(TB_DIR)/profile.$$index.log 2>&1 \
	    || echo "profile run '$$run' failed, see $(TB_DIR)/profile.$$index.log"; } & \
	done; wait
	$(TB_CLEAN_FAST)
	+$(MAKE) -C $(TB_DIR)/obj -f Vchb_top.mk $(TB_OPT) $(call TB_FAST_MAKEFLAGS,-fprofile-use) VM_USER_LDLIBS= \
	  $(TB_MAKE_JOBS) >> $(TB_DIR)/build.log 2>&1 || (tail -40 $(TB_DIR)/build.log; exit 1)
	@sed -n 's#.*/\([^/]*\)\.gcda.* profile count data file not found.*#\1#p' $(TB_DIR)/build.log \
	  | grep -v '__Slow$$' | sort -u | sed 's/^/compiled without a profile: /'
else
	$(if $(filter $(TB_DIR)/profile.mode,$?),$(TB_CLEAN_OBJECTS))
	+$(call TB_VERILATE,tb_top) > $(TB_DIR)/build.log 2>&1 || (tail -40 $(TB_DIR)/build.log; exit 1)
endif

test: $(TB_DIR)/tb_top
	bash dv/tb/run_tests.sh $(TB_DIR)/tb_top dv/tb/tests.list

throughput-full: $(TB_DIR)/tb_top
	$(TB_DIR)/tb_top --test throughput_loaded --length-ms 20

FORCE:
