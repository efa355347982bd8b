# Cayambe-SDFEC build, check and implementation targets
#
# CI runs lint, test and elab. Every check prints "PASS name" or "FAIL name",
# and each group ends with "N passed, N failed".
#
# Test owners add make fragments (dv/model/model.mk, dv/harness/harness.mk,
# dv/unit/<unit>/unit.mk). A fragment defines its test targets and appends
# their names to TESTS. A test target must print "PASS <target>" when it
# passes and "FAIL <target>" when it runs and fails, including on an
# assertion or its cycle watchdog. It reads the design only through
# $(SIM_LIST) or $(RTL_DIR), and builds below $(BUILD_DIR)/, because the
# mutant runner points both at a modified copy.

SHELL := bash
.DEFAULT_GOAL := lint
.SUFFIXES:

RTL_DIR ?= rtl
BUILD_DIR ?= build
FLOW_DIR := $(BUILD_DIR)/flow
JOBS ?= 3
TEST_JOBS ?= 1
PYTHON ?= python3

VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format

# carrier phase recovery, a top of its own
CPR_TOP := cyb_cpr
CPR_SIM_LIST := $(RTL_DIR)/cyb_cpr.f
CPR_SYN_LIST := $(RTL_DIR)/cyb_cpr_asap7.f
CPR_PKG_FILES := $(RTL_DIR)/cyb_cpr_pkg.sv
CPR_UNITS := cyb_cpr_metric cyb_cpr_estimate cyb_cpr_rotate cyb_cpr_frame cyb_cpr_pilot \
	cyb_cpr_delay cyb_cpr_ctrl

# design
TOP := cyb_sdfec
CLOCK_GATE := cyb_clock_gate
SIM_LIST := $(RTL_DIR)/cyb_sdfec.f
SYN_LIST := $(RTL_DIR)/cyb_sdfec_asap7.f
WAIVERS := $(RTL_DIR)/lint_waivers.vlt
PKG_FILES := $(addprefix $(RTL_DIR)/,$(filter %_pkg.sv,$(shell cat $(SIM_LIST) 2>/dev/null)))

# Shipped builds of the top, named by TP_LANES: reduced and full size
TOP_BUILDS := tp4 tp93

# checks
export CHECK_DIR := $(abspath $(FLOW_DIR))/checks
RUN_CHECK := dv/scripts/run_check.sh
LINT_TIMEOUT ?= 900
TEST_TIMEOUT ?= 1800
ELAB_TIMEOUT ?= 1800
SYNTH_TIMEOUT ?= 7200

include syn/asap7.mk
include tools/tools.mk

TESTS :=
TEST_BUILDS :=
CORRECTION_RUNS :=
MODEL_RUNS :=
COVERAGE_BUILDS :=
COVERAGE_RUNS :=
COVERAGE_REPORTS :=
FORMAL_RUNS :=
-include $(sort $(wildcard dv/model/model.mk dv/harness/harness.mk dv/unit/*/unit.mk dv/formal/formal.mk))
-include $(sort $(wildcard dv/cpr/*/*.mk dv/cpr/unit/*/unit.mk))
# The coverage fragment reuses the test fragments' sources and run options.
include dv/coverage/coverage.mk

# Runs the checks $(2) of group $(1), $(3) at a time, then sums them
define run_group
	@rm -rf $(CHECK_DIR)/$(1)
	$(if $(strip $(2)),-@CHECK_KEEP_GOING=1 $(MAKE) --no-print-directory -k -j$(3) -O $(2))
	@$(RUN_CHECK) --sum $(1)
endef

.PHONY: lint test elab synth format
.PHONY: correction model coverage formal pnr pnr-table mutants mutant-proofs tool-versions clean

# ---------------------------------------------------------------------------
# lint

# Until the top exists, each unit is linted as its own top.
UNITS := $(basename $(notdir $(filter-out %_pkg.sv,$(wildcard $(RTL_DIR)/cyb_*.sv))))
LINT_UNITS := $(if $(wildcard $(RTL_DIR)/$(TOP).sv),,$(filter-out $(TOP),$(UNITS)))

SV_SOURCES = $(sort $(shell find $(RTL_DIR) dv -name '*.sv' -o -name '*.svh' 2>/dev/null))
# Verilator's --lint-only reads the top flat, without its hierarchical
# blocks, and took over 15 minutes and 7.7 GB at TP_LANES = 4 before we
# stopped it. Its front end (--json-only) runs at both sizes in seconds, and
# the full pass runs at TP_LANES = 4 through --cc (lint-verilator-full-tp4).
VERILATOR_LINT = $(VERILATOR) --json-only -Wall --Mdir $(FLOW_DIR)/lint/$@ $(WAIVERS)
# A unique case keeps its default arm so that an unexpected value still gives
# known outputs, which slang's -Wextra calls redundant.
SLANG_LINT := $(SLANG) -q -Wextra -Werror -Wno-case-redundant-default

LINT_CHECKS := lint-format
LINT_CHECKS += $(foreach b,$(TOP_BUILDS),lint-verilator-$(b) lint-slang-$(b))
LINT_CHECKS += $(foreach u,$(LINT_UNITS),lint-verilator-$(u) lint-slang-$(u))
LINT_CHECKS += $(if $(LINT_UNITS),,lint-verilator-full-tp4 lint-verilator-full-tp93)

# The carrier recovery top: front end, full pass with its hierarchical
# metric blocks, and slang
LINT_CHECKS += lint-verilator-cpr lint-verilator-full-cpr lint-slang-cpr

lint:
	$(call run_group,lint,$(LINT_CHECKS),$(JOBS))

lint-format:
	@$(RUN_CHECK) lint $@ -- bash -c 'status=0; \
	  for file in "$$@"; do $(VERIBLE_FORMAT) --verify "$$file" >/dev/null || status=1; done; \
	  exit $$status' format-check $(SV_SOURCES)

lint-verilator-tp%:
	@mkdir -p $(FLOW_DIR)/lint
	@$(RUN_CHECK) --files $(SIM_LIST) --timeout $(LINT_TIMEOUT) lint $@ -- \
	  $(VERILATOR_LINT) --top-module $(TOP) -GTP_LANES=$* -F $(SIM_LIST)

# The full lint pass reads the hierarchical blocks apart only when it also
# writes code, so it runs with --cc and no build. The blocks' own runs do
# not see the file list's include folder, hence the absolute -I. It takes
# about 90 s and 1.2 GB at TP_LANES = 4, and about 3 minutes at 93, with
# 2.2 GB for the top's own run and 3.3 GB in all while that run and its
# parent are both alive.

lint-verilator-full-tp%:
	@mkdir -p $(FLOW_DIR)/lint/$@
	@$(RUN_CHECK) --files $(SIM_LIST) --timeout $(LINT_TIMEOUT) lint $@ -- \
	  $(VERILATOR) --cc -Wall --hierarchical --Mdir $(FLOW_DIR)/lint/$@ $(WAIVERS) \
	  dv/harness/harness.vlt -I$(abspath $(RTL_DIR)) --top-module $(TOP) -GTP_LANES=$* \
	  -F $(SIM_LIST)

lint-slang-tp%:
	@$(RUN_CHECK) --files $(SIM_LIST) --timeout $(LINT_TIMEOUT) lint $@ -- \
	  $(SLANG_LINT) --top $(TOP) -G TP_LANES=$* -F $(SIM_LIST)

lint-verilator-cyb_%:
	@mkdir -p $(FLOW_DIR)/lint
	@$(RUN_CHECK) --timeout $(LINT_TIMEOUT) lint $@ -- \
	  $(VERILATOR_LINT) --top-module cyb_$* +incdir+$(RTL_DIR) $(PKG_FILES) $(CPR_PKG_FILES) \
	  $(RTL_DIR)/cyb_$*.sv -y $(RTL_DIR)

lint-slang-cyb_%:
	@$(RUN_CHECK) --timeout $(LINT_TIMEOUT) lint $@ -- \
	  $(SLANG_LINT) --top cyb_$* -I $(RTL_DIR) $(PKG_FILES) $(CPR_PKG_FILES) \
	  $(RTL_DIR)/cyb_$*.sv -y $(RTL_DIR) --libext .sv

lint-verilator-cpr:
	@mkdir -p $(FLOW_DIR)/lint
	@$(RUN_CHECK) --files $(CPR_SIM_LIST) --timeout $(LINT_TIMEOUT) lint $@ -- \
	  $(VERILATOR_LINT) dv/cpr/cpr.vlt --top-module $(CPR_TOP) -F $(CPR_SIM_LIST)

lint-verilator-full-cpr:
	@mkdir -p $(FLOW_DIR)/lint/$@
	@$(RUN_CHECK) --files $(CPR_SIM_LIST) --timeout $(LINT_TIMEOUT) lint $@ -- \
	  $(VERILATOR) --cc -Wall --hierarchical --Mdir $(FLOW_DIR)/lint/$@ $(WAIVERS) \
	  dv/cpr/cpr.vlt -I$(abspath $(RTL_DIR)) --top-module $(CPR_TOP) -F $(CPR_SIM_LIST)

lint-slang-cpr:
	@$(RUN_CHECK) --files $(CPR_SIM_LIST) --timeout $(LINT_TIMEOUT) lint $@ -- \
	  $(SLANG_LINT) --top $(CPR_TOP) -F $(CPR_SIM_LIST)

format:
	$(VERIBLE_FORMAT) --inplace $(SV_SOURCES)

# ---------------------------------------------------------------------------
# test

# Shared test binaries (TEST_BUILDS) are built first, so tests that use one
# binary never build it twice when they run in parallel. A failed build shows
# up as the failure of every test that needs it.

test:
	@rm -rf $(CHECK_DIR)/test
	$(if $(strip $(TEST_BUILDS)),-@$(MAKE) --no-print-directory -k -j$(TEST_JOBS) $(TEST_BUILDS))
	$(if $(strip $(TESTS)),,@CHECK_KEEP_GOING=1 $(RUN_CHECK) test tests-defined -- \
	  bash -c 'echo "no make fragment adds to TESTS"; exit 1')
	$(if $(strip $(TESTS)),-@CHECK_KEEP_GOING=1 $(MAKE) --no-print-directory -k -j$(TEST_JOBS) -O \
	  $(addprefix run-test-,$(TESTS)))
	@$(RUN_CHECK) --sum test

run-test-%:
	@$(RUN_CHECK) --expect --timeout $(TEST_TIMEOUT) test $* -- $(MAKE) --no-print-directory $*

# ---------------------------------------------------------------------------
# coverage: instrumented builds, then the runs on them, then the merged report

coverage:
	@rm -rf $(CHECK_DIR)/coverage
	$(if $(strip $(COVERAGE_BUILDS)),-@$(MAKE) --no-print-directory -k -j$(TEST_JOBS) $(COVERAGE_BUILDS))
	$(if $(strip $(COVERAGE_RUNS)),,@CHECK_KEEP_GOING=1 $(RUN_CHECK) coverage coverage-defined -- \
	  bash -c 'echo "no make fragment adds to COVERAGE_RUNS"; exit 1')
	$(if $(strip $(COVERAGE_RUNS)),-@CHECK_KEEP_GOING=1 $(MAKE) --no-print-directory -k -j$(TEST_JOBS) -O \
	  $(addprefix run-coverage-,$(COVERAGE_RUNS)))
	$(if $(strip $(COVERAGE_REPORTS)),-@CHECK_KEEP_GOING=1 $(MAKE) --no-print-directory -k $(COVERAGE_REPORTS))
	@$(RUN_CHECK) --sum coverage

run-coverage-%:
	@$(RUN_CHECK) --expect --timeout $(TEST_TIMEOUT) coverage $* -- $(MAKE) --no-print-directory $*

# ---------------------------------------------------------------------------
# elab: synthesis reads the whole design and refuses latches, combinational
# loops, undriven and multiply driven nets

ELAB_CHECKS := $(addprefix elab-,$(TOP_BUILDS)) elab-cpr

elab:
	$(call run_group,elab,$(ELAB_CHECKS),$(JOBS))

# Both file lists must be complete, although only the simulation view is
# read here.
elab-tp%:
	@$(RUN_CHECK) --files $(SIM_LIST) --files $(SYN_LIST) --timeout $(ELAB_TIMEOUT) elab $@ -- \
	  $(call elab_command,$(TOP),$*,$(SIM_LIST))

elab-cpr:
	@$(RUN_CHECK) --files $(CPR_SIM_LIST) --files $(CPR_SYN_LIST) --timeout $(ELAB_TIMEOUT) elab $@ -- \
	  $(call elab_command,$(CPR_TOP),,$(CPR_SIM_LIST))

# ---------------------------------------------------------------------------
# synth: each unit alone at full size, slow corner, boundary constraints

# The soft stage's LRP finder and selector are twelve identical codeword
# slices each; a whole unit runs synthesis out of memory, so we take one slice.
SYNTH_UNITS := cyb_bch_lane cyb_hiho cyb_lrp_codeword cyb_select_codeword \
	cyb_desc_ring cyb_ingress cyb_egress cyb_ctrl $(CPR_UNITS)
SYNTH_PARAMS_cyb_select_codeword := LANES=93
SYNTH_DIR := $(FLOW_DIR)/synth
SYNTH_FILES = $(PKG_FILES) $(CPR_PKG_FILES) $(RTL_DIR)/asap7/$(CLOCK_GATE).sv
synth_constraints = syn/constraints/cyb_block.sdc $(wildcard syn/constraints/$(1).sdc)
synth_resets = $(or $(SYNTH_RESETS_$(1)),rst_ni)

# A whole window slice does not fit a synthesis run on the shared 24 GB
# machine: slice 1 reached 9.8 GB in its fourth minute, and slice 2 with its
# tile arrays as black boxes 8.8 GB in its twelfth, both unfinished. Slice 1
# with black-box arrays takes 3.9 GB. The other slice targets stay for a
# larger machine, and make synth runs the window by parts: slice 1 without
# its arrays, the copy pipeline, slice 4's hold registers, the ownership
# table of each slice, and each kind of tile array as one bank of its 18.
# Slices 2 and 3 take e_s = 7 from the previous boundary, as in the top. The
# 3-write 2-read bank with every port on every tile is in no slice and is
# kept to compare slice 4 against.
WINDOW_SLICES := cyb_window_entry cyb_window_soft cyb_window_last cyb_window_hard
WINDOW_PARTS := cyb_window_copy cyb_window_hold $(addprefix cyb_window_owner_,entry soft last hard)
WINDOW_BANKS := $(addprefix cyb_window_bank_,soft_w1r1 soft_w2r1 soft_w1r2 soft_w3r1 soft_w2r2 \
	soft_w3r2 soft_w2r2_held soft_w3r2_held hard_w6r4 hard_w1r1)
WINDOW_UNITS := $(WINDOW_SLICES) $(WINDOW_PARTS) $(WINDOW_BANKS)
SYNTH_UNITS += cyb_window_entry $(WINDOW_PARTS) $(WINDOW_BANKS)

$(foreach unit,$(WINDOW_SLICES),$(eval SYNTH_BLACKBOX_$(unit) := cyb_window_store))
SYNTH_PARAMS_cyb_window_soft := COPY_TICKS=7
SYNTH_PARAMS_cyb_window_copy := COPY_TICKS=7

$(foreach unit,$(filter cyb_window_owner_%,$(WINDOW_PARTS)),$(eval SYNTH_TOP_$(unit) := cyb_window_owner))
window_owner_params = NUM_BUFS=$(1) NUM_RELEASES=$(2) NUM_LOOKUPS=$(3)
SYNTH_PARAMS_cyb_window_owner_entry := $(call window_owner_params,2,1,1)
SYNTH_PARAMS_cyb_window_owner_soft := $(call window_owner_params,2,1,3)
SYNTH_PARAMS_cyb_window_owner_last := $(call window_owner_params,2,2,2) NUM_ARRIVALS=2
SYNTH_PARAMS_cyb_window_owner_hard := $(call window_owner_params,5,1,5)

$(foreach unit,$(WINDOW_BANKS),$(eval SYNTH_TOP_$(unit) := cyb_window_store_bank))
$(foreach unit,$(WINDOW_BANKS),$(eval SYNTH_TOP_FILE_$(unit) := syn/parts/cyb_window_store_bank.sv))
window_bank_params = NUM_BUFS=$(1) WIDTH=$(2) NUM_WRITES=$(3) NUM_READS=$(4) MASKED=$(5) \
	$(if $(6),LAST_REACH=$(6))
SYNTH_PARAMS_cyb_window_bank_soft_w1r1 := $(call window_bank_params,2,864,1,1,0)
SYNTH_PARAMS_cyb_window_bank_soft_w2r1 := $(call window_bank_params,2,864,2,1,0)
SYNTH_PARAMS_cyb_window_bank_soft_w1r2 := $(call window_bank_params,2,864,1,2,0)
SYNTH_PARAMS_cyb_window_bank_soft_w3r1 := $(call window_bank_params,2,864,3,1,0)
SYNTH_PARAMS_cyb_window_bank_soft_w2r2 := $(call window_bank_params,2,864,2,2,0)
SYNTH_PARAMS_cyb_window_bank_soft_w3r2 := $(call window_bank_params,2,864,3,2,0)
# Slice 4's held tiles reach at most three addresses of a bank (15 to 17 of
# bank 17), so these parts give the last port three addresses of bank 0.
SYNTH_PARAMS_cyb_window_bank_soft_w2r2_held := $(call window_bank_params,2,864,2,2,0,18'h38000)
SYNTH_PARAMS_cyb_window_bank_soft_w3r2_held := $(call window_bank_params,2,864,3,2,0,18'h38000)
SYNTH_PARAMS_cyb_window_bank_hard_w6r4 := $(call window_bank_params,5,144,6,4,1)
SYNTH_PARAMS_cyb_window_bank_hard_w1r1 := $(call window_bank_params,5,144,1,1,0)

# Every window tile has its own write enable, which synthesis turns into
# the tile's clock gate. The arrays are flip-flops by design, so the ones
# that synthesis reads as memories are built from registers here. Elsewhere
# the default limit holds, and a large array stops synthesis.
$(foreach unit,$(WINDOW_UNITS),$(eval SYNTH_MEMORY_BITS_$(unit) := 1048576))
$(foreach unit,$(WINDOW_UNITS),$(eval SYNTH_CLOCK_GATING_$(unit) := on))

synth:
	@rm -rf $(CHECK_DIR)/synth
	@rm -f $(SYNTH_DIR)/*/summary.tsv
	-@CHECK_KEEP_GOING=1 $(MAKE) --no-print-directory -k $(addprefix synth-,$(SYNTH_UNITS))
	@printf 'unit\tcells\tflip-flops\tclock_gates\tarea_um2\tslack_estimate_ps\tslack_ideal_clock_ps\n' \
	  >$(SYNTH_DIR)/summary.tsv
	@cat $(SYNTH_DIR)/*/summary.tsv >>$(SYNTH_DIR)/summary.tsv 2>/dev/null || true
	@cat $(SYNTH_DIR)/summary.tsv
	@$(RUN_CHECK) --sum synth

synth-%:
	@mkdir -p $(SYNTH_DIR)/$*
	@$(RUN_CHECK) --timeout $(SYNTH_TIMEOUT) synth $@ -- \
	  $(call synth_command,$*,$(SYNTH_DIR)/$*)

# ---------------------------------------------------------------------------
# Outside CI. Each runs what the fragments list and fails while the list is
# empty.

define outside_ci
$(1):
	$$(if $$(strip $$($(2))),$$(MAKE) --no-print-directory $$($(2)),@echo "FAIL $(1): not yet built"; exit 1)
endef

$(eval $(call outside_ci,correction,CORRECTION_RUNS))
$(eval $(call outside_ci,model,MODEL_RUNS))
$(eval $(call outside_ci,formal,FORMAL_RUNS))

# ---------------------------------------------------------------------------
# pnr: each unit synthesized, laid out, checked and proved equal to its RTL,
# one layout at a time. Units past 40,000 cells that have a size parameter
# are laid out at a reduced size (PNR_PARAMS_<unit>), and the README lists
# those sizes.
#
# Sizes laid out:
#   cyb_ctrl, cyb_desc_ring, cyb_bch_lane, cyb_egress: whole
#   cyb_ingress: whole, although it has 65,551 cells, because it is a pin
#     register with no parameter and the flow takes it in about 11 minutes
#   cyb_select_codeword: LANES=2 of 93
#   window store: one bank of a soft array (cyb_window_store_bank), one
#     write and one read port, NUM_BUFS=1 of 2, WIDTH=864
#   cyb_lrp_codeword, cyb_hiho: whole, with 160,778 and 326,388 cells at
#     synthesis, because neither has a parameter that shrinks it
#   cyb_cpr_ctrl, cyb_cpr_frame, cyb_cpr_pilot, cyb_cpr_estimate: whole
#   cyb_cpr_delay: NUM_LANES=32 of 112, with its whole event queue
#   cyb_cpr_rotate: NUM_LANES=32 of 112
#   cyb_cpr_metric: NUM_SYMBOLS=8 of 16, one group of eight symbols

PNR_UNITS := cyb_ctrl cyb_desc_ring cyb_bch_lane cyb_egress cyb_select_codeword \
	cyb_window_store_bank cyb_ingress cyb_lrp_codeword cyb_hiho
PNR_UNITS += cyb_cpr_ctrl cyb_cpr_frame cyb_cpr_pilot cyb_cpr_delay cyb_cpr_estimate \
	cyb_cpr_rotate cyb_cpr_metric
PNR_DIR := $(FLOW_DIR)/pnr
PNR_CONFIG := syn/pnr/config.mk
PNR_CORES ?= 4
PNR_TIMEOUT ?= 5400
EQUIV_TIMEOUT ?= 3600
EQUIV_THREADS ?= 4

# The proof gets its own budget, five minutes short of the check's time-out,
# so that it ends with its own verdict.
equiv_timeout = $(or $(EQUIV_TIMEOUT_$(1)),$(EQUIV_TIMEOUT))
equiv_seconds = $(shell expr $(call equiv_timeout,$(1)) - 300)

# Reduced sizes. The selector slice with two lanes (47,620 cells at
# synthesis) keeps its whole part for the 432 positions, but its compare
# tree across lanes is far shallower than at 93 lanes, so the full-size
# timing of that tree rests on make synth.
PNR_PARAMS_cyb_select_codeword := LANES=2

# The window store is laid out as one bank of a soft array with one write
# and one read port, and with one block buffer in place of two (15,552 of
# its 31,104 flip-flops). It keeps the per-tile clock gates of make synth.
PNR_TOP_FILE_cyb_window_store_bank := syn/parts/cyb_window_store_bank.sv
PNR_PARAMS_cyb_window_store_bank := $(call window_bank_params,1,864,1,1,0)
SYNTH_MEMORY_BITS_cyb_window_store_bank := 1048576
SYNTH_CLOCK_GATING_cyb_window_store_bank := on

# The delay line at 32 lanes keeps its depth of 24 ticks and its event
# queue, and only the lanes beside them are fewer. The derotator at 32 lanes
# keeps the factors of all seven sub-blocks and the four pilot taps, which
# wrap onto its lanes. The metric with eight symbols keeps one whole group,
# so its rotation, decision and adder tree are those of full size, and only
# the last sum adds one group instead of two.
PNR_PARAMS_cyb_cpr_delay := NUM_LANES=32
PNR_PARAMS_cyb_cpr_rotate := NUM_LANES=32
PNR_PARAMS_cyb_cpr_metric := NUM_SYMBOLS=8

# The egress and the selector slice are bound by their pins (7,539 and
# 5,351), so their dies are sparser than the default of 50%.
PNR_UTILIZATION_cyb_egress := 30
PNR_DENSE_PINS_cyb_egress := 1
PNR_UTILIZATION_cyb_select_codeword := 30
PNR_DENSE_PINS_cyb_select_codeword := 1

# The ingress registers 15,552 LLR bits in and 15,552 out, and its die is
# set by those pins alone, at some 5% cell area.
PNR_UTILIZATION_cyb_ingress := 4
PNR_DENSE_PINS_cyb_ingress := 1

# The LRP slice (5,191 inputs, 2,988 outputs) and the hard stage (5,272
# inputs, 10,466 outputs) take a pin on every track, and the flow may run
# past the default time-out on either.
PNR_DENSE_PINS_cyb_lrp_codeword := 1
PNR_DENSE_PINS_cyb_hiho := 1
PNR_TIMEOUT_cyb_lrp_codeword := 14400
PNR_TIMEOUT_cyb_hiho := 21600

# Each unit's checks form a group of their own, so make pnr-<unit> stands
# alone and make pnr sums them all.
pnr:
	@rm -rf $(CHECK_DIR)/pnr-netlist
	-@$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_UNITS)) $(PNR_NETLIST_TESTS)
	@$(MAKE) --no-print-directory pnr-table
	@$(RUN_CHECK) --sum $(addprefix pnr-,$(PNR_UNITS)) pnr-netlist

# One row per unit. A unit without a sign-off row failed before the check
# could read its reports, and the equivalence column is the proof's verdict.
pnr-table:
	@mkdir -p $(PNR_DIR)
	@{ printf 'unit\tsize\tcells\tsetup_wns_wc\tsetup_tns_wc\thold_wns_wc\thold_tns_wc\tsetup_wns_bc\tsetup_tns_bc\thold_wns_bc\thold_tns_bc\tdrc\tunrouted\tseconds\tequivalence\n'; \
	  for unit in $(PNR_UNITS); do \
	    case $$(cat $(CHECK_DIR)/pnr-$$unit/equiv-$$unit.result 2>/dev/null) in \
	      PASS) equiv=proved ;; FAIL) equiv=failed ;; *) equiv=not_run ;; esac; \
	    if [ -f $(PNR_DIR)/$$unit/row.tsv ]; then \
	      printf '%s\t%s\n' "$$(cat $(PNR_DIR)/$$unit/row.tsv)" $$equiv; \
	    else \
	      printf '%s\tno_signoff_row\t\t\t\t\t\t\t\t\t\t\t\t\t%s\n' $$unit $$equiv; \
	    fi; \
	  done; } >$(PNR_DIR)/summary.tsv
	@column -t -s $$'\t' $(PNR_DIR)/summary.tsv

define pnr_unit
pnr-$(1):
	@rm -rf $(CHECK_DIR)/pnr-$(1) $(PNR_DIR)/$(1)
	@mkdir -p $(PNR_DIR)/$(1)/synth $(PNR_DIR)/$(1)/layout
	@CHECK_KEEP_GOING=1 $(RUN_CHECK) --timeout $(SYNTH_TIMEOUT) pnr-$(1) synth-$(1) -- \
	  $$(call pnr_synth_command,$(1),$(PNR_DIR)/$(1)/synth)
	@CHECK_KEEP_GOING=1 $(RUN_CHECK) --timeout $(or $(PNR_TIMEOUT_$(1)),$(PNR_TIMEOUT)) pnr-$(1) layout-$(1) -- \
	  $$(call layout_command,$(1),$(PNR_DIR)/$(1)/synth/$(1).v,$(PNR_DIR)/$(1)/layout)
	@CHECK_KEEP_GOING=1 $(RUN_CHECK) pnr-$(1) signoff-$(1) -- \
	  $$(call layout_check_command,$(1),$(PNR_DIR)/$(1))
	@CHECK_KEEP_GOING=1 $(RUN_CHECK) --timeout $(call equiv_timeout,$(1)) pnr-$(1) equiv-$(1) -- \
	  $$(call equiv_command,$(1),$(PNR_DIR)/$(1))
	@$(RUN_CHECK) --sum pnr-$(1)
endef
$(foreach u,$(PNR_UNITS),$(eval $(call pnr_unit,$(u))))

include dv/netlist/netlist.mk

# mutants: each drawn fault that names its test, applied to a copy of the RTL.
# Two run at a time with one compile job each, to stay within the shared
# machine's budget, and CI, which has the machine to itself, gives each run
# four jobs. A mutant passes only when its test reports FAIL. Each
# test first runs on an unchanged copy, which must pass; that build also
# fills the compiler cache that the mutants' builds share.
MUTANTS := dv/mutants/mutants.py
MUTANT_IDS = $(shell $(PYTHON) $(MUTANTS) list)
MUTANT_TESTS = $(shell $(PYTHON) $(MUTANTS) tests)
MUTANT_RUNS ?= 2
MUTANT_JOBS ?= 1

mutants:
	@rm -rf $(CHECK_DIR)/mutants
	-@CHECK_KEEP_GOING=1 $(MAKE) --no-print-directory -k -j$(MUTANT_RUNS) -O \
	  $(addprefix mutant-clean-,$(MUTANT_TESTS))
	-@CHECK_KEEP_GOING=1 $(MAKE) --no-print-directory -k -j$(MUTANT_RUNS) -O \
	  $(addprefix mutant-,$(MUTANT_IDS))
	@$(PYTHON) $(MUTANTS) summary
	@$(RUN_CHECK) --sum mutants

# Proofs of the rows marked equivalent, outside CI: the unit of each row's
# file and the parameters of its proof. Row 32's proof holds at the 4-lane
# size of the soft stage test, and its line does not depend on LANES.
MUTANT_IDS_PROVED = $(shell $(PYTHON) $(MUTANTS) proofs)
MUTANT_PROOF_32 := cyb_select_codeword LANES=4

# Row 31 leaves entry 0 of the selector's reliability table undriven. The
# equivalence check could not relate the lane registers that the entry
# reaches (no answer), so Yosys proves by induction that a lane's candidate
# does not depend on that entry. The lanes are its only reader.
YOSYS ?= yosys
MUTANT_LANE_FILES := $(addprefix $(RTL_DIR)/,cyb_pkg.sv cyb_pattern_pkg.sv cyb_select_lane.sv) \
	dv/mutants/select_lane_entry0.sv

MUTANT_LANE_SCRIPT := read_slang -I $(RTL_DIR) $(MUTANT_LANE_FILES) --top select_lane_entry0; \
	hierarchy -top select_lane_entry0; proc; memory; flatten; opt; \
	sat -verify -tempinduct -prove same_o 1 -set-init-zero -maxsteps 4

mutant-proof-31:
	@mkdir -p $(BUILD_DIR)/mutants
	@$(RUN_CHECK) mutant-proofs $@ -- $(YOSYS) -q -l $(BUILD_DIR)/mutants/proof-31.log \
	  -p '$(MUTANT_LANE_SCRIPT)'

mutant-proofs:
	$(call run_group,mutant-proofs,$(addprefix mutant-proof-,$(MUTANT_IDS_PROVED)),1)

mutant-proof-%:
	@$(RUN_CHECK) mutant-proofs $@ -- bash -c 'copy=$$($(PYTHON) $(MUTANTS) apply $*) && \
	  $(call mutant_equiv_command,$(firstword $(MUTANT_PROOF_$*)),$(BUILD_DIR)/mutants/proof-$*/equiv,$$copy,$(wordlist 2,9,$(MUTANT_PROOF_$*)))'

mutant-clean-%:
	@$(RUN_CHECK) mutants $@ -- env MUTANT_JOBS=$(MUTANT_JOBS) $(PYTHON) $(MUTANTS) clean $*

mutant-%:
	@$(RUN_CHECK) mutants $@ -- env MUTANT_JOBS=$(MUTANT_JOBS) $(PYTHON) $(MUTANTS) run $*

# ---------------------------------------------------------------------------

tool-versions:
	@$(VERILATOR) --version; $(SLANG) --version; $(VERIBLE_FORMAT) --version
	@$(tool_versions)

clean:
	rm -rf $(BUILD_DIR)
