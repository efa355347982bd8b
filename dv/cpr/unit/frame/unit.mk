# Frame flywheel unit test: cyb_cpr_frame on a gated tick clock against a
# reference of framing, pilot slots, PRBS and the settings snapshot
#
# make cpr_unit_frame prints "PASS cpr_unit_frame" or "FAIL cpr_unit_frame".

CPR_FRAME_SRC := dv/cpr/unit/frame
CPR_FRAME_BUILD := $(BUILD_DIR)/cpr/unit/frame
CPR_FRAME_SIM := $(CPR_FRAME_BUILD)/Vtb_frame
CPR_FRAME_RTL = $(addprefix $(RTL_DIR)/,cyb_cpr_pkg.sv cyb_clock_gate.sv cyb_cpr_frame.sv)
CPR_FRAME_SEED := 1
CPR_FRAME_RANDOM := 100

# Helper modules of the unit are found by name in $(RTL_DIR).
$(CPR_FRAME_SIM): $(CPR_FRAME_RTL) $(wildcard $(RTL_DIR)/cyb_cpr_*.sv) $(CPR_FRAME_SRC)/tb_frame.sv \
    $(CPR_FRAME_SRC)/tb_frame.cpp $(CPR_FRAME_SRC)/frame_ref.h
	@mkdir -p $(@D)
	@$(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_frame +incdir+$(RTL_DIR) -y $(RTL_DIR) \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" -CFLAGS "-O1 -std=c++17 -I$(abspath $(CPR_FRAME_SRC))" \
	  -Mdir $(@D) -o Vtb_frame $(CPR_FRAME_RTL) $(CPR_FRAME_SRC)/tb_frame.sv \
	  $(abspath $(CPR_FRAME_SRC)/tb_frame.cpp) >$(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; rm -f $@; exit 1; }

.PHONY: cpr_unit_frame

# A build error, a crash or a failed assertion also reads as a failure.
cpr_unit_frame:
	@$(MAKE) -s --no-print-directory $(CPR_FRAME_SIM) || { echo "FAIL $@: the build failed"; exit 1; }
	@$(CPR_FRAME_SIM) --name $@ --seed $(CPR_FRAME_SEED) --random $(CPR_FRAME_RANDOM) \
	  +verilator+rand+reset+2 +verilator+seed+$(CPR_FRAME_SEED) \
	  >$(CPR_FRAME_BUILD)/$@.log 2>&1; status=$$?; cat $(CPR_FRAME_BUILD)/$@.log; \
	  if [[ $$status -ne 0 ]] || ! grep -qx "PASS $@" $(CPR_FRAME_BUILD)/$@.log; then \
	    grep -qx "FAIL $@" $(CPR_FRAME_BUILD)/$@.log || echo "FAIL $@"; exit 1; \
	  fi

TESTS += cpr_unit_frame

# binaries that make test builds before it runs the tests in parallel
TEST_BUILDS += $(CPR_FRAME_SIM)
