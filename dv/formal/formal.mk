# Formal proofs at small sizes and a simulation run of their concurrent twins

FORMAL_MK := $(lastword $(MAKEFILE_LIST))

ifeq ($(origin RUN_CHECK),undefined)
SHELL := bash
RUN_CHECK := dv/scripts/run_check.sh
BUILD_DIR ?= build
VERILATOR ?= verilator
export CHECK_DIR ?= $(abspath $(BUILD_DIR))/formal/checks
.DEFAULT_GOAL := formal
formal: formal-checks
include tools/tools.mk
endif

SBY ?= sby
FORMAL_SRC := dv/formal
FORMAL_BUILD := $(or $(BUILD_DIR),build)/formal
FORMAL_JOBS ?= 3
FORMAL_TIMEOUT ?= 900
FORMAL_VERILATOR := $(or $(VERILATOR),verilator)
FORMAL_SEEDS := 1 2 3

# Each proof is a task of an sby file. All of them are unbounded: k-induction
# or PDR, never a bounded run.
FORMAL_ORDER := order_ingress order_delivery order_epoch order_pass
FORMAL_WINDOW := window_banks window_plane window_hard window_hard_reads $(addprefix window_slice,1 2 3 4)
FORMAL_SVA := order_sva window_sva
FORMAL_CHECKS := $(FORMAL_ORDER) $(FORMAL_WINDOW) $(FORMAL_SVA) $(FORMAL_SVA:%=%_verilator)

FORMAL_RUNS += formal-checks

.PHONY: formal-checks $(FORMAL_CHECKS)

formal-checks:
	@rm -rf $(CHECK_DIR)/formal
	-@CHECK_KEEP_GOING=1 $(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) -O -f $(FORMAL_MK) \
	  $(addprefix formal-check-,$(FORMAL_CHECKS))
	@$(RUN_CHECK) --sum formal

formal-check-%:
	@$(RUN_CHECK) --timeout $(FORMAL_TIMEOUT) formal $* -- \
	  $(MAKE) --no-print-directory -f $(FORMAL_MK) $*

# A proof passes only when the solver reports PASS. A failed, undecided or
# crashed proof fails.
define formal_proof
$(2):
	@rm -rf $(FORMAL_BUILD)/$(2)
	@mkdir -p $(FORMAL_BUILD)
	$(SBY) -f $(FORMAL_SRC)/$(1) -d $(FORMAL_BUILD)/$(2) $(3) >$(FORMAL_BUILD)/$(2).log 2>&1; \
	  status=$$$$?; grep -E 'summary|DONE' $(FORMAL_BUILD)/$(2).log; \
	  [[ $$$$status -eq 0 ]] && grep -q 'DONE (PASS' $(FORMAL_BUILD)/$(2).log
endef
$(foreach proof,$(FORMAL_ORDER),$(eval $(call formal_proof,cyb_order.sby,$(proof),$(proof:order_%=%))))
$(foreach proof,$(FORMAL_WINDOW),$(eval $(call formal_proof,cyb_window.sby,$(proof),$(proof:window_%=%))))

# The concurrent twins on random traffic: in the team's simulator through the
# macro sim_command of tools/tools.mk, which takes a file list, a top and a
# seed, and in Verilator. The first fails while tools/tools.mk has no such
# macro. $(1) is the check, $(2) the command of one run with the shell
# variable seed.
define formal_sva_runs
	@mkdir -p $(FORMAL_BUILD)/sva
	@status=0; \
	for seed in $(FORMAL_SEEDS); do \
	  log=$(FORMAL_BUILD)/sva/$@_seed$$seed.log; \
	  $(2) >$$log 2>&1 || status=1; \
	  tail -n 4 $$log; \
	  grep -qx 'PASS $(1)' $$log || status=1; \
	done; \
	exit $$status
endef

order_sva window_sva:
	$(if $(value sim_command),,@echo "tools/tools.mk defines no sim_command"; exit 1)
	$(call formal_sva_runs,$@,$(call sim_command,$(FORMAL_SRC)/$@.f,tb_$(@:%_sva=%),$$seed) \
	  +seed=$$seed)

# $(1) the check, $(2) the testbench top
define formal_verilator
$(FORMAL_BUILD)/sva/$(1)/V$(2): $(FORMAL_SRC)/$(1).f $(wildcard $(FORMAL_SRC)/*.sv rtl/*.sv rtl/*.svh)
	@mkdir -p $$(@D)
	$(FORMAL_VERILATOR) --binary --timing --assert -j 3 -Wno-fatal -Wno-lint -Wno-style \
	  --top-module $(2) -Mdir $$(@D) -CFLAGS -O1 -F $$< >$$(@D)/build.log 2>&1 \
	  || { tail -n 30 $$(@D)/build.log; exit 1; }

$(1)_verilator: $(FORMAL_BUILD)/sva/$(1)/V$(2)
	$$(call formal_sva_runs,$(1),$$< +seed=$$$$seed)
endef
$(eval $(call formal_verilator,order_sva,tb_order))
$(eval $(call formal_verilator,window_sva,tb_window))
