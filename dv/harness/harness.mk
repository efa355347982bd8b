# Top-level harness: cyb_sdfec in Verilator against the reference model
#
# Standalone: make -f dv/harness/harness.mk [harness-test|test-long|top_<name>]
# Paths are relative to the repository root.

ifeq ($(origin RUN_CHECK),undefined)
SHELL := bash
RUN_CHECK := dv/scripts/run_check.sh
export CHECK_DIR ?= $(abspath $(or $(BUILD_DIR),build))/harness/checks
VERILATOR ?= verilator
.DEFAULT_GOAL := harness-test
-include dv/model/model.mk
endif

HARNESS_SRC      := dv/harness
HARNESS_BUILD    := $(or $(BUILD_DIR),build)/harness
HARNESS_LIST     := $(or $(SIM_LIST),$(or $(RTL_DIR),rtl)/cyb_sdfec.f)
HARNESS_MODEL    := dv/model
HARNESS_MODEL_LIB := $(or $(BUILD_DIR),build)/model/libcybmodel.a
HARNESS_JOBS     ?= 3
HARNESS_SEED     ?= 1
HARNESS_LONG_TIMEOUT ?= 7200
HARNESS_VERILATOR := $(or $(VERILATOR),verilator)

HARNESS_ALL_SRCS := $(sort $(wildcard $(HARNESS_SRC)/*.cpp))
HARNESS_SRCS := $(filter-out %/top_dut_model.cpp,$(HARNESS_ALL_SRCS))
HARNESS_SELF_SRCS := $(filter-out %/top_dut.cpp,$(HARNESS_ALL_SRCS))
HARNESS_HDRS := $(sort $(wildcard $(HARNESS_SRC)/*.h)) $(wildcard $(HARNESS_MODEL)/*.h)
HARNESS_RTL := $(addprefix $(dir $(HARNESS_LIST)),$(filter %.sv,$(shell cat $(HARNESS_LIST) 2>/dev/null))) \
	$(wildcard $(dir $(HARNESS_LIST))*.svh)

# regular set, reduced size (TP_LANES = 4)
HARNESS_TESTS := \
	top_full_rate top_full_min top_full_max top_full_hard_off top_full_bypass \
	top_random_gaps top_random_init top_tp_every_block top_tp_step \
	top_llr_zero top_llr_saturated top_miscorrect5 \
	top_reset_mid_window top_reset_phases_gaps top_rst_first_cycle top_resync_flags_irq \
	top_bypass_toggle top_hard_toggle top_anchor_toggle \
	top_sync_misplaced top_sync_missing top_sync_back_to_back top_stray_start_gaps \
	top_commit_bs_cycle top_commit_twice top_commit_random \
	top_finding1_stage5_on top_finding1_stage5_off top_c3_late_update \
	top_flush_encoded top_flush_unrelated \
	top_counters top_counter_latch top_counter_clear_race top_irq \
	top_apb_reset_mid_traffic top_apb_first_cycle top_registers \
	top_apb_unmapped_writes top_apb_strobes top_irq_stage_cfg top_event_reset_loss \
	top_reset_mid_output top_apb_reset_block_start top_sync_fill_starts top_epoch_wrap \
	top_apb_reset_in_transfer top_long_gaps top_soak \
	top_commit_bs_gaps top_reset_first_access top_irq_cfg_timing top_event_rows \
	top_hard_mix top_llr_extremes top_long_idle top_counter_reads_race \
	top_status_event_edge top_irq_large_uncorr top_valid_in_reset

# Full-size cases (TP_LANES = 93), outside CI. The full-size build runs with
# one job to bound its memory.
HARNESS_FULL_TP93 := top_full_max top_tp_step top_llr_saturated top_commit_random
HARNESS_FULL_TESTS := $(addsuffix _tp93,$(HARNESS_FULL_TP93))
HARNESS_JOBS_93 ?= 1

# long set, reduced size and full size; the soak runs once per seed
HARNESS_SOAK_SEEDS ?= 2 3 4 5 6 7 8 9
HARNESS_LONG_TP4 := top_commit_1000 top_counters_long top_reset_phases
HARNESS_LONG_SOAK := $(addprefix top_soak_seed,$(HARNESS_SOAK_SEEDS)) \
	$(addprefix top_soak_resets_seed,$(HARNESS_SOAK_SEEDS))
HARNESS_LONG_TESTS := $(HARNESS_LONG_TP4) $(HARNESS_LONG_SOAK) top_commit_1000_tp93

TESTS += $(HARNESS_TESTS)

.PHONY: harness-build harness-build-tp93 harness-test harness-self test-long test-full-size
.PHONY: $(HARNESS_TESTS) $(HARNESS_LONG_TP4) $(HARNESS_LONG_SOAK) $(HARNESS_FULL_TESTS)
.PHONY: top_commit_1000_tp93 top_window_set

# One Verilated build per TP_LANES. Assertions are on and the initial state
# is random when a test asks for it (two-state, seeded). harness.vlt names the
# units that are Verilated on their own, one at a time, to bound the memory
# of each Verilator process. The stamp covers the design; a change to the
# harness alone recompiles the harness and relinks.
HARNESS_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

$(HARNESS_BUILD)/tp%/verilated.stamp: $(HARNESS_RTL) $(HARNESS_SRC)/harness.vlt \
    $(HARNESS_SRC)/harness.mk | $(HARNESS_MODEL_LIB)
	@mkdir -p $(@D)
	@echo "building the harness at TP_LANES = $* (log $(@D)/build.log)"
	@$(HARNESS_VERILATOR) --cc --exe --build -j $(or $(HARNESS_JOBS_$*),$(HARNESS_JOBS)) \
	  --top-module cyb_sdfec \
	  -GTP_LANES=$* --assert --x-assign unique --x-initial unique \
	  --hierarchical --hierarchical-threads 1 -MAKEFLAGS "$(HARNESS_OPT)" \
	  -Wno-fatal -Wno-lint -Wno-style -Mdir $(@D)/obj -o $(abspath $(@D))/Vcyb_sdfec_top \
	  -I$(abspath $(dir $(HARNESS_LIST))) $(HARNESS_SRC)/harness.vlt -F $(HARNESS_LIST) \
	  $(HARNESS_COVERAGE_FLAGS_tp$*) \
	  -CFLAGS "-std=c++17 -DTP_LANES=$* -I$(abspath $(HARNESS_SRC)) -I$(abspath $(HARNESS_MODEL))" \
	  -LDFLAGS "$(abspath $(HARNESS_MODEL_LIB))" \
	  $(abspath $(HARNESS_SRCS)) >$(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }
	@touch $@

$(HARNESS_BUILD)/tp%/Vcyb_sdfec_top: $(HARNESS_BUILD)/tp%/verilated.stamp $(HARNESS_SRCS) \
    $(HARNESS_HDRS) $(HARNESS_MODEL_LIB)
	@rm -f $@
	@$(MAKE) --no-print-directory -C $(@D)/obj -f Vcyb_sdfec.mk -j $(or $(HARNESS_JOBS_$*),$(HARNESS_JOBS)) \
	  $(HARNESS_OPT) >>$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }
	@test -x $@ || { echo "no harness executable after the build"; exit 1; }

harness-build: $(HARNESS_BUILD)/tp4/Vcyb_sdfec_top
harness-build-tp93: $(HARNESS_BUILD)/tp93/Vcyb_sdfec_top

# each test is a target that prints "PASS <name>" or "FAIL <name>". The
# coverage fragment, where it is included, instruments the TP_LANES = 4 build
# and names each test's coverage data.
$(HARNESS_TESTS): %: $(HARNESS_BUILD)/tp4/Vcyb_sdfec_top
	@$(HARNESS_COVERAGE_ENV) $< +test=$@ +seed=$(HARNESS_SEED)

# The window's mutants run this set on the reduced-size build, stopping at the
# first test that fails. A test fails by its own FAIL line or by an assertion;
# any other exit stops the set without a verdict.
HARNESS_WINDOW_SET := top_full_rate top_random_gaps top_reset_mid_window top_c3_late_update \
	top_finding1_stage5_on top_hard_toggle top_flush_encoded top_sync_misplaced

top_window_set: $(HARNESS_BUILD)/tp4/Vcyb_sdfec_top
	@for name in $(HARNESS_WINDOW_SET); do \
	  $< +test=$$name +seed=$(HARNESS_SEED) >$(<D)/$@.log 2>&1; status=$$?; cat $(<D)/$@.log; \
	  if [[ $$status -ne 0 ]]; then \
	    if grep -qE "^FAIL $$name$$|Assertion failed" $(<D)/$@.log; then echo "FAIL $@"; \
	    else echo "$@: $$name ended with status $$status"; fi; \
	    exit 1; \
	  fi; \
	done; echo "PASS $@"

$(HARNESS_LONG_TP4): %: $(HARNESS_BUILD)/tp4/Vcyb_sdfec_top
	@$< +test=$@ +seed=$(HARNESS_SEED)

$(filter top_soak_seed%,$(HARNESS_LONG_SOAK)): top_soak_seed%: $(HARNESS_BUILD)/tp4/Vcyb_sdfec_top
	@$< +test=top_soak +name=$@ +seed=$*

$(filter top_soak_resets_seed%,$(HARNESS_LONG_SOAK)): top_soak_resets_seed%: \
    $(HARNESS_BUILD)/tp4/Vcyb_sdfec_top
	@$< +test=top_soak_resets +name=$@ +seed=$*

$(HARNESS_FULL_TESTS) top_commit_1000_tp93: %_tp93: $(HARNESS_BUILD)/tp93/Vcyb_sdfec_top
	@$< +test=$* +name=$@ +seed=$(HARNESS_SEED)

harness-test:
	@rm -rf $(CHECK_DIR)/harness
	-@CHECK_KEEP_GOING=1 $(MAKE) --no-print-directory -k -f $(firstword $(MAKEFILE_LIST)) \
	  $(addprefix harness-run-,$(HARNESS_TESTS))
	@$(RUN_CHECK) --sum harness

harness-run-%:
	@$(RUN_CHECK) --expect --timeout 1800 harness $* -- \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $*

# outside CI: long runs, each with its run time in its log
test-long:
	@rm -rf $(CHECK_DIR)/test-long
	-@CHECK_KEEP_GOING=1 $(MAKE) --no-print-directory -k -f $(firstword $(MAKEFILE_LIST)) \
	  $(addprefix harness-long-,$(HARNESS_LONG_TESTS))
	@$(RUN_CHECK) --sum test-long

harness-long-%:
	@$(RUN_CHECK) --expect --timeout $(HARNESS_LONG_TIMEOUT) test-long $* -- \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $*

# The full-size binary is built first, in a check of its own, so that its
# build time and a failed build show apart from the runs.
test-full-size:
	@rm -rf $(CHECK_DIR)/test-full-size
	-@CHECK_KEEP_GOING=1 $(RUN_CHECK) --timeout $(HARNESS_LONG_TIMEOUT) test-full-size \
	  harness-build-tp93 -- $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  harness-build-tp93
	-@CHECK_KEEP_GOING=1 $(MAKE) --no-print-directory -k -f $(firstword $(MAKEFILE_LIST)) \
	  $(addprefix harness-full-,$(HARNESS_FULL_TESTS) $(FULL_SIZE_TESTS))
	@$(RUN_CHECK) --sum test-full-size

harness-full-%:
	@$(RUN_CHECK) --expect --timeout $(HARNESS_LONG_TIMEOUT) test-full-size $* -- \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $*

# Outside CI: every test with a second reference model in place of the design.
# It checks the harness's own rules (latency, flags, epochs, counter sums)
# against the model, and needs only the Verilator runtime.
HARNESS_SELF := $(HARNESS_BUILD)/self/top_self
HARNESS_VROOT = $(shell $(HARNESS_VERILATOR) --getenv VERILATOR_ROOT)

$(HARNESS_SELF): $(HARNESS_SELF_SRCS) $(HARNESS_HDRS) $(HARNESS_MODEL_LIB)
	@mkdir -p $(@D)
	g++ -std=c++17 -O2 -DTP_LANES=4 -I$(HARNESS_SRC) -I$(HARNESS_MODEL) \
	  -I$(HARNESS_VROOT)/include -I$(HARNESS_VROOT)/include/vltstd $(HARNESS_SELF_SRCS) \
	  $(HARNESS_VROOT)/include/verilated.cpp $(HARNESS_VROOT)/include/verilated_threads.cpp \
	  $(HARNESS_MODEL_LIB) -pthread -o $@

harness-self: $(HARNESS_SELF)
	@rm -rf $(CHECK_DIR)/harness-self
	-@for name in $(HARNESS_TESTS) $(HARNESS_LONG_TP4); do \
	  CHECK_KEEP_GOING=1 $(RUN_CHECK) --expect harness-self $$name -- $< +test=$$name; \
	done
	@$(RUN_CHECK) --sum harness-self

# binaries that make test builds before it runs the tests in parallel
TEST_BUILDS += $(HARNESS_BUILD)/tp4/Vcyb_sdfec_top
