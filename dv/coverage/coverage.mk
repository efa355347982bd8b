# Line, branch and cover point coverage of the RTL
#
# Each run below is a check of its own, and so are the three figures of the
# merged report.

COV_BUILD := $(BUILD_DIR)/coverage
COV_SRC := dv/coverage
COV_DATA := $(COV_BUILD)/data
COV_REPORT := $(COV_BUILD)/report
COV_SCRIPT := $(COV_SRC)/coverage_report.py
COV_EXCLUSIONS := $(COV_SRC)/exclusions.txt
COV_CONFIG := $(COV_SRC)/coverage.vlt
COV_FLAGS := --coverage-line --coverage-user -CFLAGS -I$(abspath $(COV_SRC)) $(COV_CONFIG)

# cover point modules, each bound into its unit
cov_binds = $(addprefix $(COV_SRC)/,$(addsuffix _cover.sv,$(1)))
COV_BINDS_TOP := $(call cov_binds,cyb_sdfec cyb_ctrl cyb_ingress cyb_soft_stage cyb_hiho)

# ---------------------------------------------------------------------------
# top level at TP_LANES = 4
#
# make test runs the top-level tests on the harness's own build at TP_LANES =
# 4, which gets the counters and the cover points here, and each test writes
# its data where the coverage group looks for it. A mutant run builds from a
# modified copy of the RTL and needs no counters, so only the shipped RTL is
# instrumented. The mutant runner names its copy rtl/ as well and turns the
# counters off with COVERAGE_TOP=off.

COV_TOP := $(HARNESS_BUILD)/tp4/Vcyb_sdfec_top
COVERAGE_TOP ?= $(if $(filter rtl,$(RTL_DIR)),on,off)

ifeq ($(COVERAGE_TOP),on)
HARNESS_COVERAGE_FLAGS_tp4 = $(COV_FLAGS) $(COV_BINDS_TOP)
HARNESS_COVERAGE_ENV = mkdir -p $(COV_DATA) && rm -f $(COV_DATA)/cov_$@.*.dat && \
	CYB_COVERAGE_PREFIX=$(abspath $(COV_DATA))/cov_$@
$(HARNESS_BUILD)/tp4/verilated.stamp: $(COV_BINDS_TOP) $(COV_SRC)/coverage_dump.h $(COV_CONFIG)
endif

# A test's data from make test is reused when it is newer than the build and
# the test passed there. Otherwise the test runs here.
COV_TOP_RUNS := $(addprefix cov_,$(HARNESS_TESTS))
$(COV_TOP_RUNS): cov_%:
	@if [[ -n $$(find $(COV_DATA) -name '$@.*.dat' -newer $(COV_TOP) 2>/dev/null) ]] && \
	    grep -qx PASS $(CHECK_DIR)/test/$*.result 2>/dev/null; then \
	  echo "data of make test, $$(ls $(COV_DATA)/$@.*.dat | wc -l) file(s)"; echo "PASS $@"; \
	else \
	  if $(MAKE) --no-print-directory $* && ls $(COV_DATA)/$@.*.dat >/dev/null 2>&1; then \
	    echo "PASS $@"; else echo "FAIL $@"; exit 1; fi; \
	fi

# ---------------------------------------------------------------------------
# unit tests, each on one instrumented build of its testbench

COV_VERILATOR = $(VERILATOR) --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint \
	-Wno-style -j $(JOBS) $(COV_FLAGS) +incdir+$(RTL_DIR)

# $(1) build folder; the build log and its time go there
cov_build_log = >$(1)/build.log 2>&1 || { tail -n 30 $(1)/build.log; exit 1; }
cov_timed = /usr/bin/time -v -o $(1)/build.time

COV_CTRL := $(COV_BUILD)/ctrl/sim
$(COV_CTRL): $(CTRL_RTL) $(CTRL_DIR)/ctrl_bench.sv $(CTRL_DIR)/tb_cyb_ctrl.sv \
    $(call cov_binds,cyb_ctrl) $(COV_CONFIG)
	@mkdir -p $(@D)
	@$(call cov_timed,$(@D)) $(COV_VERILATOR) --binary --timing --timescale 1ns/1ps \
	  -I$(CTRL_DIR) -GTP_LANES=93 --top-module tb_cyb_ctrl --Mdir $(@D)/obj -o $(abspath $@) \
	  $(CTRL_RTL) $(CTRL_DIR)/ctrl_bench.sv $(CTRL_DIR)/tb_cyb_ctrl.sv \
	  $(call cov_binds,cyb_ctrl) $(call cov_build_log,$(@D))

COV_FRONT := $(COV_BUILD)/front/sim
$(COV_FRONT): $(FRONT_SOURCES) $(call cov_binds,cyb_ingress) $(COV_CONFIG)
	@mkdir -p $(@D)
	@$(call cov_timed,$(@D)) $(COV_VERILATOR) --binary --timing --top-module tb_front \
	  -CFLAGS -O2 --Mdir $(@D)/obj -o $(abspath $@) $(FRONT_SOURCES) \
	  $(call cov_binds,cyb_ingress) $(call cov_build_log,$(@D))

COV_HIHO := $(COV_BUILD)/hiho/sim
$(COV_HIHO): $(HIHO_RTL) $(HIHO_SRC)/tb_hiho.sv $(HIHO_SRC)/tb_hiho.cpp $(MODEL_LIB) \
    $(call cov_binds,cyb_hiho) $(COV_SRC)/coverage_dump.h $(COV_CONFIG)
	@mkdir -p $(@D)
	@$(call cov_timed,$(@D)) $(COV_VERILATOR) --cc --exe --build --top-module tb_hiho -GSTAGE=0 \
	  -CFLAGS "-O0 -std=c++17 -I$(abspath dv/model)" -LDFLAGS "$(abspath $(MODEL_LIB))" \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -Mdir $(@D)/obj -o $(abspath $@) \
	  $(HIHO_RTL) $(HIHO_SRC)/tb_hiho.sv $(call cov_binds,cyb_hiho) \
	  $(abspath $(HIHO_SRC)/tb_hiho.cpp) $(call cov_build_log,$(@D))

COV_LANE := $(COV_BUILD)/lane/sim
$(COV_LANE): $(BCH_RTL) $(BCH_TB)/tb_bch_lane.cpp $(BCH_DEPS) $(COV_SRC)/coverage_dump.h \
    $(COV_CONFIG)
	@mkdir -p $(@D)
	@$(call cov_timed,$(@D)) $(COV_VERILATOR) --cc --exe --build --top-module cyb_bch_lane \
	  -CFLAGS "-O2 -std=c++17 -I$(abspath dv/model) -I$(abspath $(BCH_TB))" \
	  -Mdir $(@D)/obj -o $(abspath $@) $(BCH_RTL) \
	  $(abspath $(BCH_TB)/tb_bch_lane.cpp $(BCH_MODEL_SRC)) $(call cov_build_log,$(@D))

COVERAGE_BUILDS += $(COV_TOP) $(COV_CTRL) $(COV_FRONT) $(COV_HIHO) $(COV_LANE)

# ---------------------------------------------------------------------------
# runs

# $(1) check name, $(2) command. The run passes when the command exits 0 and
# prints no FAIL line; each run writes $(COV_DATA)/<check>.<n>.dat.
define cov_run
	@mkdir -p $(COV_DATA)
	@rm -f $(COV_DATA)/$(1).*.dat
	@CYB_COVERAGE_PREFIX=$(abspath $(COV_DATA))/$(1) $(2) >$(COV_DATA)/$(1).log 2>&1; \
	  status=$$?; tail -n 3 $(COV_DATA)/$(1).log; \
	  if [[ $$status -eq 0 ]] && ! grep -q '^FAIL' $(COV_DATA)/$(1).log; then \
	    echo "PASS $(1)"; else echo "FAIL $(1)"; exit 1; fi
endef

COV_HIHO_RUNS := $(addprefix cov_hiho_,$(HIHO_CASES))
$(COV_HIHO_RUNS): cov_hiho_%:
	$(call cov_run,$@,$(COV_HIHO) --case $* --name $@ --seed $(HIHO_SEED) \
	  --anchor-file $(HIHO_ANCHOR_CASE) +verilator+rand+reset+2 +verilator+seed+$(HIHO_SEED))

COV_FRONT_RUNS := $(addprefix cov_front_unit_s,$(FRONT_SEEDS))
$(COV_FRONT_RUNS): cov_front_unit_s%:
	$(call cov_run,$@,$(COV_FRONT) +seed=$* \
	  +verilator+coverage+file+$(COV_DATA)/$@.0.dat)

cov_ctrl_unit:
	$(call cov_run,$@,$(COV_CTRL) +seed=$(CTRL_SEED) +verilator+seed+$(CTRL_SEED) \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(COV_DATA)/$@.0.dat)

cov_bch_lane:
	$(call cov_run,$@,$(COV_LANE) $(BCH_RUN_ARGS))

COV_DECODER_RUNS := $(COV_TOP_RUNS) $(COV_HIHO_RUNS) $(COV_FRONT_RUNS) cov_ctrl_unit cov_bch_lane
COVERAGE_RUNS += $(COV_DECODER_RUNS)

.PHONY: $(COVERAGE_RUNS) coverage-merge coverage-lines coverage-branches coverage-points

# ---------------------------------------------------------------------------
# merged report: per-module figures, cover points and an annotated listing

coverage-merge:
	@$(RUN_CHECK) coverage $@ -- $(PYTHON) $(COV_SCRIPT) merge --data $(COV_DATA) \
	  --out $(COV_REPORT) --rtl $(RTL_DIR) --exclusions $(COV_EXCLUSIONS) \
	  --covers $(COV_BINDS_TOP) -- $(COV_DECODER_RUNS)

coverage-lines coverage-branches coverage-points: coverage-%: coverage-merge
	@$(RUN_CHECK) coverage $@ -- $(PYTHON) $(COV_SCRIPT) check $* --out $(COV_REPORT)

COVERAGE_REPORTS += coverage-lines coverage-branches coverage-points

# ---------------------------------------------------------------------------
# carrier recovery, reported apart from the decoder
#
# Only the carrier recovery's own sources (cyb_cpr*.sv) are counted, so the
# shared reset synchronizer and clock gate stay with the decoder's figures.
# make coverage-cpr runs this part alone, as its own check group.

COV_CPR_REPORT := $(COV_BUILD)/cpr_report
COV_CPR_EXCLUSIONS := $(COV_SRC)/cpr_exclusions.txt
COV_CPR_UNITS := cyb_cpr cyb_cpr_ctrl cyb_cpr_frame cyb_cpr_estimate cyb_cpr_pilot cyb_cpr_delay \
	cyb_cpr_queue
COV_BINDS_CPR := $(call cov_binds,$(COV_CPR_UNITS))
COV_CPR_GROUP ?= coverage
COV_CPR_CONFIG := $(COV_SRC)/cpr_coverage.vlt
COV_CPR_FLAGS := $(COV_FLAGS) $(COV_CPR_CONFIG)

# The top-level tests run on the harness's own build, instrumented as the
# decoder's is and off for a mutant's copy.
COVERAGE_CPR ?= $(COVERAGE_TOP)
COV_CPR_TOP := $(CPR_HARNESS_BIN)

ifeq ($(COVERAGE_CPR),on)
CPR_HARNESS_COVERAGE_FLAGS = $(COV_CPR_FLAGS) $(COV_BINDS_CPR)
CPR_HARNESS_COVERAGE_ENV = mkdir -p $(COV_DATA) && rm -f $(COV_DATA)/cov_$@.*.dat && \
	CYB_COVERAGE_PREFIX=$(abspath $(COV_DATA))/cov_$@
$(CPR_HARNESS_BUILD)/rtl/verilated.stamp: $(COV_BINDS_CPR) $(COV_SRC)/coverage_dump.h $(COV_CONFIG) \
    $(COV_CPR_CONFIG)
endif

COV_CPR_TOP_RUNS := $(addprefix cov_,$(CPR_TOP_ALL))
$(COV_CPR_TOP_RUNS): cov_%:
	@if [[ -n $$(find $(COV_DATA) -name '$@.*.dat' -newer $(COV_CPR_TOP) 2>/dev/null) ]] && \
	    grep -qx PASS $(CHECK_DIR)/test/$*.result 2>/dev/null; then \
	  echo "data of make test, $$(ls $(COV_DATA)/$@.*.dat | wc -l) file(s)"; echo "PASS $@"; \
	else \
	  if $(MAKE) --no-print-directory $* && ls $(COV_DATA)/$@.*.dat >/dev/null 2>&1; then \
	    echo "PASS $@"; else echo "FAIL $@"; exit 1; fi; \
	fi

# register block unit test
COV_CPR_CTRL := $(COV_BUILD)/cpr_ctrl/sim
$(COV_CPR_CTRL): $(CPR_CTRL_RTL) $(CPR_CTRL_DIR)/cpr_ctrl_tb_pkg.sv $(CPR_CTRL_DIR)/cpr_ctrl_bench.sv \
    $(CPR_CTRL_DIR)/tb_cyb_cpr_ctrl.sv $(call cov_binds,cyb_cpr_ctrl) $(COV_CONFIG) $(COV_CPR_CONFIG)
	@mkdir -p $(@D)
	@$(call cov_timed,$(@D)) $(COV_VERILATOR) $(COV_CPR_CONFIG) --binary --timing --timescale 1ns/1ps \
	  -I$(CPR_CTRL_DIR) --top-module tb_cyb_cpr_ctrl --Mdir $(@D)/obj -o $(abspath $@) \
	  $(CPR_CTRL_RTL) $(CPR_CTRL_DIR)/cpr_ctrl_tb_pkg.sv $(CPR_CTRL_DIR)/cpr_ctrl_bench.sv \
	  $(CPR_CTRL_DIR)/tb_cyb_cpr_ctrl.sv $(call cov_binds,cyb_cpr_ctrl) $(call cov_build_log,$(@D))

cov_cpr_ctrl_unit:
	$(call cov_run,$@,$(COV_CPR_CTRL) +seed=$(CPR_CTRL_SEED) +verilator+seed+$(CPR_CTRL_SEED) \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(COV_DATA)/$@.0.dat)

# Estimator, pilot detector, delay line and frame unit tests. Each C++
# bench writes its data before its model's final().
#
# $(1) unit, $(2) its RTL, $(3) further compiler flags, $(4) units bound
define cov_cpr_unit_build
COV_CPR_$(1) := $$(COV_BUILD)/cpr_$(1)/Vtb_$(1)
$$(COV_CPR_$(1)): $(2) $$(wildcard $$(RTL_DIR)/cyb_cpr_*.sv) dv/cpr/unit/$(1)/tb_$(1).sv \
    dv/cpr/unit/$(1)/tb_$(1).cpp dv/cpr/unit/frame/frame_ref.h $$(call cov_binds,$(4)) \
    $$(COV_SRC)/coverage_dump.h $$(COV_CONFIG) $$(COV_CPR_CONFIG)
	@mkdir -p $$(@D)
	@$$(call cov_timed,$$(@D)) $$(COV_VERILATOR) $$(COV_CPR_CONFIG) --cc --exe --build \
	  --top-module tb_$(1) -y $$(RTL_DIR) -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" \
	  -CFLAGS "-O1 -std=c++17 $(3)" -Mdir $$(@D)/obj -o $$(abspath $$@) $(2) \
	  dv/cpr/unit/$(1)/tb_$(1).sv $$(call cov_binds,$(4)) $$(abspath dv/cpr/unit/$(1)/tb_$(1).cpp) \
	  $$(call cov_build_log,$$(@D))
endef

$(eval $(call cov_cpr_unit_build,bps,$(CPR_BPS_RTL),,cyb_cpr_estimate))
$(eval $(call cov_cpr_unit_build,pilot,$(CPR_PILOT_RTL),-I$(abspath dv/cpr/unit/frame),cyb_cpr_pilot))
$(eval $(call cov_cpr_unit_build,delay,$(CPR_DELAY_RTL),,cyb_cpr_delay cyb_cpr_queue))
$(eval $(call cov_cpr_unit_build,frame,$(CPR_FRAME_RTL),-I$(abspath dv/cpr/unit/frame),cyb_cpr_frame))

cov_cpr_unit_bps:
	$(call cov_run,$@,$(COV_CPR_bps) --name $@ --seed $(CPR_BPS_SEED) --runs $(CPR_BPS_RUNS) \
	  --cycles $(CPR_BPS_CYCLES) +verilator+rand+reset+2 +verilator+seed+$(CPR_BPS_SEED))

cov_cpr_unit_pilot:
	$(call cov_run,$@,$(COV_CPR_pilot) --name $@ --seed $(CPR_PILOT_SEED) --random $(CPR_PILOT_RANDOM) \
	  +verilator+rand+reset+2 +verilator+seed+$(CPR_PILOT_SEED))

cov_cpr_unit_delay:
	$(call cov_run,$@,$(COV_CPR_delay) --name $@ --seed $(CPR_DELAY_SEED) --runs $(CPR_DELAY_RUNS) \
	  --cycles $(CPR_DELAY_CYCLES) +verilator+rand+reset+2 +verilator+seed+$(CPR_DELAY_SEED))

cov_cpr_unit_frame:
	$(call cov_run,$@,$(COV_CPR_frame) --name $@ --seed $(CPR_FRAME_SEED) --random $(CPR_FRAME_RANDOM) \
	  +verilator+rand+reset+2 +verilator+seed+$(CPR_FRAME_SEED))

COV_CPR_UNIT_RUNS := cov_cpr_ctrl_unit cov_cpr_unit_bps cov_cpr_unit_pilot cov_cpr_unit_delay \
	cov_cpr_unit_frame
COV_CPR_BUILDS := $(COV_CPR_TOP) $(COV_CPR_CTRL) $(COV_CPR_bps) $(COV_CPR_pilot) $(COV_CPR_delay) \
	$(COV_CPR_frame)
COV_CPR_RUNS := $(COV_CPR_TOP_RUNS) $(COV_CPR_UNIT_RUNS)
COV_CPR_REPORTS := coverage-cpr-lines coverage-cpr-branches coverage-cpr-points

COVERAGE_BUILDS += $(COV_CPR_BUILDS)
COVERAGE_RUNS += $(COV_CPR_RUNS)
COVERAGE_REPORTS += $(COV_CPR_REPORTS)

.PHONY: $(COV_CPR_RUNS) coverage-cpr coverage-cpr-merge $(COV_CPR_REPORTS)

coverage-cpr-merge:
	@$(RUN_CHECK) $(COV_CPR_GROUP) $@ -- $(PYTHON) $(COV_SCRIPT) merge --data $(COV_DATA) \
	  --out $(COV_CPR_REPORT) --rtl $(RTL_DIR) --exclusions $(COV_CPR_EXCLUSIONS) \
	  --files 'cyb_cpr*.sv' --covers $(COV_BINDS_CPR) -- $(COV_CPR_RUNS)

$(COV_CPR_REPORTS): coverage-cpr-%: coverage-cpr-merge
	@$(RUN_CHECK) $(COV_CPR_GROUP) $@ -- $(PYTHON) $(COV_SCRIPT) check $* --out $(COV_CPR_REPORT)

# the carrier recovery's part of make coverage, alone
coverage-cpr:
	@rm -rf $(CHECK_DIR)/coverage-cpr
	-@$(MAKE) --no-print-directory -k -j$(TEST_JOBS) $(COV_CPR_BUILDS)
	-@CHECK_KEEP_GOING=1 $(MAKE) --no-print-directory -k -j$(TEST_JOBS) -O \
	  $(addprefix coverage-cpr-run-,$(COV_CPR_RUNS))
	-@CHECK_KEEP_GOING=1 $(MAKE) --no-print-directory -k COV_CPR_GROUP=coverage-cpr $(COV_CPR_REPORTS)
	@$(RUN_CHECK) --sum coverage-cpr

coverage-cpr-run-%:
	@$(RUN_CHECK) --expect --timeout $(TEST_TIMEOUT) coverage-cpr $* -- $(MAKE) --no-print-directory $*
