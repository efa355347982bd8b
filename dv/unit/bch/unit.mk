# BCH lane and lane array unit tests
#
#   make test-bch            both tests
#   make bch_lane bch_array  one of them
#
# Expected values come from the reference model's decoder (dv/model).

BCH_BUILD := $(BUILD_DIR)/bch
BCH_TB := dv/unit/bch
BCH_MODEL_SRC := dv/model/cyb_code.cpp
BCH_DEPS := $(BCH_TB)/bch_tb.h $(BCH_MODEL_SRC) dv/model/cyb_code.h dv/model/cyb_consts.h
BCH_RTL := $(addprefix $(RTL_DIR)/,cyb_pkg.sv cyb_pattern_pkg.sv cyb_clock_gate.sv \
	cyb_bch_lane.sv)

# The array test runs at full size. The lane is built as its own model
# (hierarchical), because a flat model of 1,116 lanes takes too long to build.
BCH_ARRAY_LANES ?= 93
BCH_SEED ?= 1

BCH_VERILATOR = verilator --cc --exe --build -j $(JOBS) --assert -Wno-fatal -Wno-lint \
	-Wno-style --x-assign unique --x-initial unique +incdir+$(RTL_DIR) \
	-CFLAGS "-O2 -std=c++17 -I$(abspath dv/model) -I$(abspath $(BCH_TB))"

# latency under test, from the package
BCH_DEPTH = $(shell sed -n 's/^ *localparam int unsigned D_LANE *= *\([0-9][0-9]*\);.*/\1/p' \
	$(RTL_DIR)/cyb_pkg.sv)
BCH_RUN_ARGS = +verilator+rand+reset+2 +verilator+seed+$(BCH_SEED) +depth+$(BCH_DEPTH)

TESTS += bch_lane bch_array

.PHONY: test-bch bch_lane bch_array

test-bch: bch_lane bch_array

$(BCH_BUILD)/lane/Vtb: $(BCH_RTL) $(BCH_TB)/tb_bch_lane.cpp $(BCH_DEPS)
	@mkdir -p $(@D)
	@$(BCH_VERILATOR) --top-module cyb_bch_lane -Mdir $(@D) -o Vtb $(BCH_RTL) \
	  $(abspath $(BCH_TB)/tb_bch_lane.cpp $(BCH_MODEL_SRC)) >$(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; echo "FAIL bch_lane: build"; exit 1; }

$(BCH_BUILD)/array/Vtb: $(BCH_RTL) $(RTL_DIR)/cyb_bch.sv $(BCH_TB)/tb_bch_array.cpp $(BCH_DEPS)
	@mkdir -p $(@D)
	@$(BCH_VERILATOR) --hierarchical --top-module cyb_bch -GLANES=$(BCH_ARRAY_LANES) \
	  -Mdir $(@D) -o Vtb $(BCH_RTL) $(RTL_DIR)/cyb_bch.sv \
	  $(abspath $(BCH_TB)/tb_bch_array.cpp $(BCH_MODEL_SRC)) >$(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; echo "FAIL bch_array: build"; exit 1; }

bch_lane: $(BCH_BUILD)/lane/Vtb
	@$< $(BCH_RUN_ARGS)

bch_array: $(BCH_BUILD)/array/Vtb
	@$< $(BCH_RUN_ARGS) +lanes+$(BCH_ARRAY_LANES)

# binaries that make test builds before it runs the tests in parallel
TEST_BUILDS += $(BCH_BUILD)/lane/Vtb $(BCH_BUILD)/array/Vtb
