# Carrier recovery proofs at small sizes and their concurrent twins in simulation

CPR_FORMAL_MK := $(lastword $(MAKEFILE_LIST))

ifeq ($(origin RUN_CHECK),undefined)
SHELL := bash
RUN_CHECK := dv/scripts/run_check.sh
BUILD_DIR ?= build
VERILATOR ?= verilator
export CHECK_DIR ?= $(abspath $(BUILD_DIR))/formal/checks
.DEFAULT_GOAL := cpr-formal-checks
include tools/tools.mk
endif

SBY ?= sby
CPR_FORMAL_SRC := dv/cpr/formal
CPR_FORMAL_BUILD := $(or $(BUILD_DIR),build)/formal/cpr
CPR_FORMAL_JOBS ?= $(or $(FORMAL_JOBS),3)
CPR_FORMAL_TIMEOUT ?= 900
CPR_FORMAL_VERILATOR := $(or $(VERILATOR),verilator)
CPR_FORMAL_SEEDS := 1 2 3

# Each proof is a task of an sby file, by k-induction. None is a bounded run.
CPR_FORMAL_UNITS := cpr_formal_unwrap cpr_formal_queue cpr_formal_exit
CPR_FORMAL_TOP := cpr_formal_latency cpr_formal_epoch
CPR_FORMAL_SVA := cpr_formal_unwrap_sva cpr_formal_exit_sva cpr_formal_top_sva
CPR_FORMAL_CHECKS := $(CPR_FORMAL_UNITS) $(CPR_FORMAL_TOP) $(CPR_FORMAL_SVA)

# The twins in Verilator repeat the ones in the team's simulator, and the
# top's build alone takes about four minutes, so they run outside CI in
# make cpr-formal-verilator.
CPR_FORMAL_VERILATOR_CHECKS := $(CPR_FORMAL_SVA:%=%_verilator)

FORMAL_RUNS += cpr-formal-checks

.PHONY: cpr-formal-checks cpr-formal-verilator $(CPR_FORMAL_CHECKS) $(CPR_FORMAL_VERILATOR_CHECKS)

# The slowest checks start first.
cpr-formal-checks:
	@rm -rf $(CHECK_DIR)/cpr-formal
	-@CHECK_KEEP_GOING=1 $(MAKE) --no-print-directory -k -j$(CPR_FORMAL_JOBS) -O -f $(CPR_FORMAL_MK) \
	  $(addprefix cpr-formal-check-,cpr_formal_queue cpr_formal_exit \
	  $(filter-out cpr_formal_queue cpr_formal_exit,$(CPR_FORMAL_CHECKS)))
	@$(RUN_CHECK) --sum cpr-formal

cpr-formal-verilator:
	@rm -rf $(CHECK_DIR)/cpr-formal-verilator
	-@CHECK_KEEP_GOING=1 $(MAKE) --no-print-directory -k -j$(CPR_FORMAL_JOBS) -O -f $(CPR_FORMAL_MK) \
	  $(addprefix cpr-formal-verilator-check-,$(CPR_FORMAL_VERILATOR_CHECKS))
	@$(RUN_CHECK) --sum cpr-formal-verilator

cpr-formal-verilator-check-%:
	@$(RUN_CHECK) --timeout $(CPR_FORMAL_TIMEOUT) cpr-formal-verilator $* -- \
	  $(MAKE) --no-print-directory -f $(CPR_FORMAL_MK) $*

# Each check prints its wall-clock time after its verdict.
cpr-formal-check-%:
	@start=$$(date +%s); \
	$(RUN_CHECK) --timeout $(CPR_FORMAL_TIMEOUT) cpr-formal $* -- \
	  $(MAKE) --no-print-directory -f $(CPR_FORMAL_MK) $*; \
	status=$$?; echo "    $* took $$(( $$(date +%s) - start )) s"; exit $$status

# A proof passes only when the solver reports PASS. A failed, undecided or
# crashed proof fails.
define cpr_formal_proof
$(2):
	@rm -rf $(CPR_FORMAL_BUILD)/$(2)
	@mkdir -p $(CPR_FORMAL_BUILD)
	$(SBY) -f $(CPR_FORMAL_SRC)/$(1) -d $(CPR_FORMAL_BUILD)/$(2) $(3) >$(CPR_FORMAL_BUILD)/$(2).log 2>&1; \
	  status=$$$$?; grep -E 'summary|DONE' $(CPR_FORMAL_BUILD)/$(2).log; \
	  [[ $$$$status -eq 0 ]] && grep -q 'DONE (PASS' $(CPR_FORMAL_BUILD)/$(2).log
endef
$(foreach proof,$(CPR_FORMAL_UNITS),$(eval $(call cpr_formal_proof,cyb_cpr_units.sby,$(proof),$(proof:cpr_formal_%=%))))
$(foreach proof,$(CPR_FORMAL_TOP),$(eval $(call cpr_formal_proof,cyb_cpr_top.sby,$(proof),$(proof:cpr_formal_%=%))))

# The concurrent twins on random traffic: in the team's simulator through the
# macro sim_command of tools/tools.mk (file list, top, seed), and in
# Verilator. $(1) is the check, $(2) the command of one run with the shell
# variable seed.
define cpr_formal_sva_runs
	@mkdir -p $(CPR_FORMAL_BUILD)/sva
	@status=0; \
	for seed in $(CPR_FORMAL_SEEDS); do \
	  log=$(CPR_FORMAL_BUILD)/sva/$@_seed$$seed.log; \
	  $(2) >$$log 2>&1 || status=1; \
	  grep -E '^(PASS|FAIL) |Error|ERROR|%Error' $$log | head -n 5; \
	  grep -qx 'PASS $(1)' $$log || status=1; \
	done; \
	exit $$status
endef

# the check's testbench top: tb_cpr_<name>
cpr_formal_tb = tb_cpr_$(patsubst cpr_formal_%_sva,%,$(1))

$(CPR_FORMAL_SVA):
	$(if $(value sim_command),,@echo "tools/tools.mk defines no sim_command"; exit 1)
	$(call cpr_formal_sva_runs,$@,$(call sim_command,$(CPR_FORMAL_SRC)/sva_$(@:cpr_formal_%_sva=%).f,$(call cpr_formal_tb,$@),$$seed) \
	  +seed=$$seed)

# $(1) the check. One Verilator build runs at a time, whatever the number
# of jobs, to spare the shared build machine.
define cpr_formal_verilator
$(CPR_FORMAL_BUILD)/sva/$(1)/V$(call cpr_formal_tb,$(1)): $(CPR_FORMAL_SRC)/sva_$(1:cpr_formal_%_sva=%).f \
    $(wildcard $(CPR_FORMAL_SRC)/*.sv rtl/*.sv rtl/*.svh)
	@mkdir -p $$(@D)
	flock $(CPR_FORMAL_BUILD)/sva/verilator.lock nice -n 5 $(CPR_FORMAL_VERILATOR) --binary --timing --assert -j 3 -Wno-fatal -Wno-lint -Wno-style \
	  --top-module $(call cpr_formal_tb,$(1)) -Mdir $$(@D) -CFLAGS -O1 -F $$< >$$(@D)/build.log 2>&1 \
	  || { tail -n 30 $$(@D)/build.log; exit 1; }

$(1)_verilator: $(CPR_FORMAL_BUILD)/sva/$(1)/V$(call cpr_formal_tb,$(1))
	$$(call cpr_formal_sva_runs,$(1),$$< +seed=$$$$seed)
endef
$(foreach check,$(CPR_FORMAL_SVA),$(eval $(call cpr_formal_verilator,$(check))))
