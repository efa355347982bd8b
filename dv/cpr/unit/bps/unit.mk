# Phase estimator unit test: seven metrics and the estimator of one
# polarization against a plain BPS in the testbench
#
# make cpr_unit_bps prints "PASS cpr_unit_bps" or "FAIL cpr_unit_bps".

CPR_BPS_SRC := dv/cpr/unit/bps
CPR_BPS_BUILD := $(BUILD_DIR)/cpr/unit/bps
CPR_BPS_SIM := $(CPR_BPS_BUILD)/Vtb_bps
CPR_BPS_RTL = $(addprefix $(RTL_DIR)/,cyb_cpr_pkg.sv cyb_cpr_metric.sv cyb_cpr_estimate.sv)
CPR_BPS_SEED := 1
CPR_BPS_RUNS := 4
CPR_BPS_CYCLES := 5000

# Helper modules of the units are found by name in $(RTL_DIR).
$(CPR_BPS_SIM): $(CPR_BPS_RTL) $(wildcard $(RTL_DIR)/cyb_cpr_*.sv) $(CPR_BPS_SRC)/tb_bps.sv \
    $(CPR_BPS_SRC)/tb_bps.cpp
	@mkdir -p $(@D)
	@$(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_bps +incdir+$(RTL_DIR) -y $(RTL_DIR) \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" -CFLAGS "-O1 -std=c++17" \
	  -Mdir $(@D) -o Vtb_bps $(CPR_BPS_RTL) $(CPR_BPS_SRC)/tb_bps.sv \
	  $(abspath $(CPR_BPS_SRC)/tb_bps.cpp) >$(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; rm -f $@; exit 1; }

.PHONY: cpr_unit_bps

# A build error, a crash or a failed assertion also reads as a failure.
cpr_unit_bps:
	@$(MAKE) -s --no-print-directory $(CPR_BPS_SIM) || { echo "FAIL $@: the build failed"; exit 1; }
	@$(CPR_BPS_SIM) --name $@ --seed $(CPR_BPS_SEED) --runs $(CPR_BPS_RUNS) \
	  --cycles $(CPR_BPS_CYCLES) +verilator+rand+reset+2 +verilator+seed+$(CPR_BPS_SEED) \
	  >$(CPR_BPS_BUILD)/$@.log 2>&1; status=$$?; cat $(CPR_BPS_BUILD)/$@.log; \
	  if [[ $$status -ne 0 ]] || ! grep -qx "PASS $@" $(CPR_BPS_BUILD)/$@.log; then \
	    grep -qx "FAIL $@" $(CPR_BPS_BUILD)/$@.log || echo "FAIL $@"; exit 1; \
	  fi

TESTS += cpr_unit_bps

# binaries that make test builds before it runs the tests in parallel
TEST_BUILDS += $(CPR_BPS_SIM)
