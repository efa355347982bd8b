# Delay line unit test: cyb_cpr_delay of one polarization against an exit
# model of the event queue and the quarter-turn correction
#
# make cpr_unit_delay prints "PASS cpr_unit_delay" or "FAIL cpr_unit_delay".

CPR_DELAY_SRC := dv/cpr/unit/delay
CPR_DELAY_BUILD := $(BUILD_DIR)/cpr/unit/delay
CPR_DELAY_SIM := $(CPR_DELAY_BUILD)/Vtb_delay
CPR_DELAY_RTL = $(addprefix $(RTL_DIR)/,cyb_cpr_pkg.sv cyb_cpr_delay.sv)
CPR_DELAY_SEED := 1
CPR_DELAY_RUNS := 10
CPR_DELAY_CYCLES := 600

# Helper modules of the unit are found by name in $(RTL_DIR).
$(CPR_DELAY_SIM): $(CPR_DELAY_RTL) $(wildcard $(RTL_DIR)/cyb_cpr_*.sv) $(CPR_DELAY_SRC)/tb_delay.sv \
    $(CPR_DELAY_SRC)/tb_delay.cpp 
	@mkdir -p $(@D)
	@$(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_delay +incdir+$(RTL_DIR) -y $(RTL_DIR) \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" -CFLAGS "-O1 -std=c++17" \
	  -Mdir $(@D) -o Vtb_delay $(CPR_DELAY_RTL) $(CPR_DELAY_SRC)/tb_delay.sv \
	  $(abspath $(CPR_DELAY_SRC)/tb_delay.cpp) >$(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; rm -f $@; exit 1; }

.PHONY: cpr_unit_delay

# A build error, a crash or a failed assertion also reads as a failure.
cpr_unit_delay:
	@$(MAKE) -s --no-print-directory $(CPR_DELAY_SIM) || { echo "FAIL $@: the build failed"; exit 1; }
	@$(CPR_DELAY_SIM) --name $@ --seed $(CPR_DELAY_SEED) --runs $(CPR_DELAY_RUNS) --cycles $(CPR_DELAY_CYCLES) \
	  +verilator+rand+reset+2 +verilator+seed+$(CPR_DELAY_SEED) \
	  >$(CPR_DELAY_BUILD)/$@.log 2>&1; status=$$?; cat $(CPR_DELAY_BUILD)/$@.log; \
	  if [[ $$status -ne 0 ]] || ! grep -qx "PASS $@" $(CPR_DELAY_BUILD)/$@.log; then \
	    grep -qx "FAIL $@" $(CPR_DELAY_BUILD)/$@.log || echo "FAIL $@"; exit 1; \
	  fi

TESTS += cpr_unit_delay

# binaries that make test builds before it runs the tests in parallel
TEST_BUILDS += $(CPR_DELAY_SIM)
