# Pilot detector unit test: cyb_cpr_pilot of one polarization against a
# reference of the voting, lock, slip position and event rules
#
# make cpr_unit_pilot prints "PASS cpr_unit_pilot" or "FAIL cpr_unit_pilot".

CPR_PILOT_SRC := dv/cpr/unit/pilot
CPR_PILOT_BUILD := $(BUILD_DIR)/cpr/unit/pilot
CPR_PILOT_SIM := $(CPR_PILOT_BUILD)/Vtb_pilot
CPR_PILOT_RTL = $(addprefix $(RTL_DIR)/,cyb_cpr_pkg.sv cyb_cpr_pilot.sv)
CPR_PILOT_SEED := 1
CPR_PILOT_RANDOM := 60

# Helper modules of the unit are found by name in $(RTL_DIR).
$(CPR_PILOT_SIM): $(CPR_PILOT_RTL) $(wildcard $(RTL_DIR)/cyb_cpr_*.sv) $(CPR_PILOT_SRC)/tb_pilot.sv \
    $(CPR_PILOT_SRC)/tb_pilot.cpp dv/cpr/unit/frame/frame_ref.h
	@mkdir -p $(@D)
	@$(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_pilot +incdir+$(RTL_DIR) -y $(RTL_DIR) \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" -CFLAGS "-O1 -std=c++17 -I$(abspath dv/cpr/unit/frame)" \
	  -Mdir $(@D) -o Vtb_pilot $(CPR_PILOT_RTL) $(CPR_PILOT_SRC)/tb_pilot.sv \
	  $(abspath $(CPR_PILOT_SRC)/tb_pilot.cpp) >$(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; rm -f $@; exit 1; }

.PHONY: cpr_unit_pilot

# A build error, a crash or a failed assertion also reads as a failure.
cpr_unit_pilot:
	@$(MAKE) -s --no-print-directory $(CPR_PILOT_SIM) || { echo "FAIL $@: the build failed"; exit 1; }
	@$(CPR_PILOT_SIM) --name $@ --seed $(CPR_PILOT_SEED) --random $(CPR_PILOT_RANDOM) \
	  +verilator+rand+reset+2 +verilator+seed+$(CPR_PILOT_SEED) \
	  >$(CPR_PILOT_BUILD)/$@.log 2>&1; status=$$?; cat $(CPR_PILOT_BUILD)/$@.log; \
	  if [[ $$status -ne 0 ]] || ! grep -qx "PASS $@" $(CPR_PILOT_BUILD)/$@.log; then \
	    grep -qx "FAIL $@" $(CPR_PILOT_BUILD)/$@.log || echo "FAIL $@"; exit 1; \
	  fi

TESTS += cpr_unit_pilot

# binaries that make test builds before it runs the tests in parallel
TEST_BUILDS += $(CPR_PILOT_SIM)
