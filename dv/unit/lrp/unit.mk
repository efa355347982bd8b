# Unit test of the LRP tournament cyb_lrp_sort against a plain selection
#
# make lrp_sort prints "PASS lrp_sort" or "FAIL lrp_sort".

LRP_DIR := $(BUILD_DIR)/lrp/unit
LRP_SIM := $(LRP_DIR)/obj/Vtb_lrp_sort
LRP_SOURCES := $(RTL_DIR)/cyb_pkg.sv $(RTL_DIR)/cyb_lrp_sort.sv dv/unit/lrp/tb_lrp_sort.sv
LRP_SEED := 1
LRP_WORDS := 20000

# Registers start from random values, and the first outputs are not checked
# until the first word has passed the pipeline.
$(LRP_SIM): $(LRP_SOURCES)
	@mkdir -p $(LRP_DIR)
	@$(VERILATOR) --binary --timing --assert -j $(JOBS) --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_lrp_sort +incdir+$(RTL_DIR) \
	  -Mdir $(LRP_DIR)/obj -CFLAGS -O0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  $(LRP_SOURCES) >$(LRP_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(LRP_DIR)/build.log; exit 1; }

.PHONY: lrp_sort

lrp_sort:
	@$(MAKE) -s --no-print-directory $(LRP_SIM) || { echo "FAIL $@: the build failed"; exit 1; }
	@$(LRP_SIM) +seed=$(LRP_SEED) +cycles=$(LRP_WORDS) +verilator+rand+reset+2 \
	  +verilator+seed+$(LRP_SEED) >$(LRP_DIR)/$@.log 2>&1; status=$$?; cat $(LRP_DIR)/$@.log; \
	  if [[ $$status -ne 0 ]] || ! grep -qx "PASS $@" $(LRP_DIR)/$@.log; then \
	    grep -qx "FAIL $@" $(LRP_DIR)/$@.log || echo "FAIL $@"; exit 1; \
	  fi

TESTS += lrp_sort

# binaries that make test builds before it runs the tests in parallel
TEST_BUILDS += $(LRP_SIM)
