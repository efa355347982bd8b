# Top-level harness of cyb_cpr in Verilator against the carrier recovery model
#
# Standalone: make -f dv/cpr/harness/harness.mk [cpr-harness-test|cpr-harness-self|cpr_top_<name>]
# Paths are relative to the repository root.

ifeq ($(origin RUN_CHECK),undefined)
SHELL := bash
RUN_CHECK := dv/scripts/run_check.sh
export CHECK_DIR ?= $(abspath $(or $(BUILD_DIR),build))/cpr/harness/checks
VERILATOR ?= verilator
.DEFAULT_GOAL := cpr-harness-test
-include dv/cpr/model/model.mk
endif

CPR_HARNESS_SRC := dv/cpr/harness
CPR_HARNESS_BUILD := $(or $(BUILD_DIR),build)/cpr/harness
CPR_HARNESS_LIST := $(or $(CPR_SIM_LIST),$(or $(RTL_DIR),rtl)/cyb_cpr.f)
CPR_HARNESS_VLT := dv/cpr/cpr.vlt
CPR_HARNESS_MODEL ?= dv/cpr/model
CPR_MODEL_LIB ?= $(or $(BUILD_DIR),build)/cpr/model/libcprmodel.a
CPR_HARNESS_JOBS ?= 3
CPR_HARNESS_SEED ?= 1
CPR_HARNESS_VERILATOR := $(or $(VERILATOR),verilator)

CPR_HARNESS_ALL_SRCS := $(sort $(wildcard $(CPR_HARNESS_SRC)/*.cpp))
CPR_HARNESS_SRCS := $(filter-out %/cpr_dut_self.cpp,$(CPR_HARNESS_ALL_SRCS))
CPR_HARNESS_SELF_SRCS := $(filter-out %/cpr_dut.cpp,$(CPR_HARNESS_ALL_SRCS))
CPR_HARNESS_HDRS := $(sort $(wildcard $(CPR_HARNESS_SRC)/*.h)) $(wildcard $(CPR_HARNESS_MODEL)/*.h)
CPR_HARNESS_RTL := $(addprefix $(dir $(CPR_HARNESS_LIST)),$(filter %.sv,$(shell cat $(CPR_HARNESS_LIST) 2>/dev/null))) \
	$(wildcard $(dir $(CPR_HARNESS_LIST))*.svh)

CPR_TOP_TESTS := \
	cpr_top_full_rate cpr_top_random_gaps \
	cpr_top_commit_frame_start cpr_top_commit_pending cpr_top_settings_midstream cpr_top_commit_random \
	cpr_top_jump_pilot cpr_top_jump_boundary cpr_top_jump_double cpr_top_frequency_steps \
	cpr_top_slip_start_t7 cpr_top_slip_start_t8 cpr_top_jump_random_p28 \
	cpr_top_slip_second_jump cpr_top_slip_after_acquisition cpr_top_slip_gap \
	cpr_top_zero_input cpr_top_saturated_input cpr_top_zero_queue \
	cpr_top_frame_missing cpr_top_frame_stray cpr_top_frame_moved \
	cpr_top_bypass_toggle cpr_top_correction_off_jump cpr_top_restart_meets_slip \
	cpr_top_events_one_cycle \
	cpr_top_acquire_quadrants cpr_top_slip_every_cycle \
	cpr_top_reset_datapath cpr_top_reset_apb \
	cpr_top_apb_map cpr_top_apb_strobes cpr_top_apb_errors cpr_top_epoch_wrap \
	cpr_top_counter_latch cpr_top_counter_clear_race cpr_top_irq_clear_race \
	cpr_top_soak

# the soak again on its own seed, from a random initial state
CPR_TOP_VARIANTS := cpr_top_soak_random_start
CPR_TOP_ALL := $(CPR_TOP_TESTS) $(CPR_TOP_VARIANTS)

TESTS += $(CPR_TOP_ALL)

.PHONY: cpr-harness-build cpr-harness-test cpr-harness-self $(CPR_TOP_ALL)

# One Verilated build with assertions on, and a random two-state initial
# state when a test asks for one. The stamp covers the design, so a change
# to the harness alone recompiles the harness and relinks.
CPR_HARNESS_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
CPR_HARNESS_BIN := $(CPR_HARNESS_BUILD)/rtl/Vcyb_cpr_top

$(CPR_HARNESS_BUILD)/rtl/verilated.stamp: $(CPR_HARNESS_LIST) $(CPR_HARNESS_RTL) $(CPR_HARNESS_VLT) \
    $(CPR_HARNESS_SRC)/harness.mk | $(CPR_MODEL_LIB)
	@mkdir -p $(@D)
	@echo "building the carrier recovery harness (log $(@D)/build.log)"
	@$(CPR_HARNESS_VERILATOR) --cc --exe --build -j $(CPR_HARNESS_JOBS) --top-module cyb_cpr \
	  --assert --x-assign unique --x-initial unique --hierarchical -MAKEFLAGS "$(CPR_HARNESS_OPT)" \
	  -Wno-fatal -Wno-lint -Wno-style -Mdir $(@D)/obj -o $(abspath $(CPR_HARNESS_BIN)) \
	  -I$(abspath $(dir $(CPR_HARNESS_LIST))) $(CPR_HARNESS_VLT) -F $(CPR_HARNESS_LIST) \
	  $(CPR_HARNESS_COVERAGE_FLAGS) \
	  -CFLAGS "-std=c++17 -I$(abspath $(CPR_HARNESS_SRC)) -I$(abspath $(CPR_HARNESS_MODEL))" \
	  -LDFLAGS "$(abspath $(CPR_MODEL_LIB))" \
	  $(abspath $(CPR_HARNESS_SRCS)) >$(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }
	@touch $@

$(CPR_HARNESS_BIN): $(CPR_HARNESS_BUILD)/rtl/verilated.stamp $(CPR_HARNESS_SRCS) $(CPR_HARNESS_HDRS) \
    $(CPR_MODEL_LIB)
	@rm -f $@
	@$(MAKE) --no-print-directory -C $(@D)/obj -f Vcyb_cpr.mk -j $(CPR_HARNESS_JOBS) \
	  $(CPR_HARNESS_OPT) >>$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }
	@test -x $@ || { echo "no harness executable after the build"; exit 1; }

cpr-harness-build: $(CPR_HARNESS_BIN)

# each test is a target that prints "PASS <name>" or "FAIL <name>". The
# coverage fragment, where it is included, instruments the build and names
# each test's coverage data.
$(CPR_TOP_TESTS): %: $(CPR_HARNESS_BIN)
	@$(CPR_HARNESS_COVERAGE_ENV) $< +test=$@ +seed=$(CPR_HARNESS_SEED)

cpr_top_soak_random_start: $(CPR_HARNESS_BIN)
	@$(CPR_HARNESS_COVERAGE_ENV) $< +test=cpr_top_soak +name=$@ +seed=2 +init=random

cpr-harness-test:
	@rm -rf $(CHECK_DIR)/cpr-harness
	-@CHECK_KEEP_GOING=1 $(MAKE) --no-print-directory -k -f $(firstword $(MAKEFILE_LIST)) \
	  $(addprefix cpr-harness-run-,$(CPR_TOP_ALL))
	@$(RUN_CHECK) --sum cpr-harness

cpr-harness-run-%:
	@$(RUN_CHECK) --expect --timeout 1800 cpr-harness $* -- \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $*

# Outside CI, every test runs with a second model in place of the design. It
# checks the harness's own rules (latency, outcomes against the sent
# symbols, register values) against the model, and needs no simulator.
CPR_HARNESS_SELF := $(CPR_HARNESS_BUILD)/self/cpr_top_self

$(CPR_HARNESS_SELF): $(CPR_HARNESS_SELF_SRCS) $(CPR_HARNESS_HDRS) $(CPR_MODEL_LIB)
	@mkdir -p $(@D)
	g++ -std=c++17 -O2 -I$(CPR_HARNESS_SRC) -I$(CPR_HARNESS_MODEL) $(CPR_HARNESS_SELF_SRCS) \
	  $(CPR_MODEL_LIB) -o $@

cpr-harness-self: $(CPR_HARNESS_SELF)
	@rm -rf $(CHECK_DIR)/cpr-harness-self
	-@for name in $(CPR_TOP_TESTS); do \
	  CHECK_KEEP_GOING=1 $(RUN_CHECK) --expect cpr-harness-self $$name -- $< +test=$$name \
	    +seed=$(CPR_HARNESS_SEED); \
	done
	@$(RUN_CHECK) --sum cpr-harness-self

# binaries that make test builds before it runs the tests in parallel
TEST_BUILDS += $(CPR_HARNESS_BIN)
