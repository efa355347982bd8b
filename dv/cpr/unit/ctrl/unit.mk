# cyb_cpr_ctrl unit tests: the register block against its testbench model,
# and the software header against the register block
#
#   make test-cpr-ctrl      both, or each: cpr_ctrl_unit cpr_ctrl_header

RTL_DIR ?= rtl
BUILD_DIR ?= build
PYTHON ?= python3
VERILATOR ?= verilator

CPR_CTRL_DIR := dv/cpr/unit/ctrl
CPR_CTRL_BUILD := $(BUILD_DIR)/cpr_ctrl
CPR_CTRL_HEADER := sw/cyb_cpr_regs.h
CPR_CTRL_RTL = $(RTL_DIR)/cyb_cpr_pkg.sv $(RTL_DIR)/cyb_reset_sync.sv $(RTL_DIR)/cyb_cpr_ctrl.sv
CPR_CTRL_SEED ?= 1
CPR_CTRL_TIMEOUT ?= 900
# The counter width checks force the counter flops, which Verilator reports
# as a second driver, hence -Wno-fatal.
CPR_CTRL_VFLAGS := --binary --timing --timescale 1ns/1ps --assert -j 3 -Wno-fatal --x-assign unique \
	--x-initial unique -I$(RTL_DIR) -I$(CPR_CTRL_DIR)

TESTS += cpr_ctrl_unit cpr_ctrl_header

.PHONY: test-cpr-ctrl cpr_ctrl_unit cpr_ctrl_header

test-cpr-ctrl:
	@status=0; \
	for check in cpr_ctrl_unit cpr_ctrl_header; do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $$check || status=1; \
	done; \
	exit $$status

# Builds and runs one testbench: $(1) check, $(2) top, $(3) folder, $(4)
# further Verilator options. The check passes when the run ends cleanly,
# prints PASS lines and no FAIL line.
define cpr_ctrl_sim
	@mkdir -p $(3); rm -f $(3)/run.log; \
	if $(VERILATOR) $(CPR_CTRL_VFLAGS) --top-module $(2) --Mdir $(3) -o sim $(4) $(CPR_CTRL_RTL) \
	    $(CPR_CTRL_DIR)/cpr_ctrl_tb_pkg.sv $(CPR_CTRL_DIR)/cpr_ctrl_bench.sv \
	    $(CPR_CTRL_DIR)/$(2).sv >$(3)/build.log 2>&1; then \
	  timeout $(CPR_CTRL_TIMEOUT) $(3)/sim +seed=$(CPR_CTRL_SEED) +verilator+seed+$(CPR_CTRL_SEED) \
	    +verilator+rand+reset+2 >$(3)/run.log 2>&1; \
	  status=$$?; \
	  grep -E '^(PASS|FAIL) ' $(3)/run.log; \
	else \
	  status=1; \
	  tail -n 20 $(3)/build.log; \
	fi; \
	if [ $$status -eq 0 ] && grep -q '^PASS ' $(3)/run.log && ! grep -q '^FAIL ' $(3)/run.log; then \
	  echo "PASS $(1)"; \
	else \
	  [ -f $(3)/run.log ] && tail -n 15 $(3)/run.log; \
	  echo "FAIL $(1)"; \
	  exit 1; \
	fi
endef

cpr_ctrl_unit:
	$(call cpr_ctrl_sim,$@,tb_cyb_cpr_ctrl,$(CPR_CTRL_BUILD)/unit)

# The header must compile as C and C++, also beside the decoder's, and its
# table drives the check.
cpr_ctrl_header:
	@mkdir -p $(CPR_CTRL_BUILD)/header; \
	if printf '#include "cyb_cpr_regs.h"\n#include "cyb_sdfec_regs.h"\n' | \
	    $(CC) -x c -std=c99 -Wall -Wextra -pedantic -Werror -Isw -fsyntax-only - && \
	  printf '#include "cyb_cpr_regs.h"\n' | \
	    $(CXX) -x c++ -std=c++11 -Wall -Wextra -pedantic -Werror -Isw -fsyntax-only - && \
	  $(PYTHON) $(CPR_CTRL_DIR)/header_table.py $(CPR_CTRL_HEADER) \
	    $(CPR_CTRL_BUILD)/header/cyb_cpr_regs.svh; then \
	  echo "PASS cpr_ctrl_header_parse"; \
	else \
	  echo "FAIL cpr_ctrl_header_parse"; \
	  echo "FAIL cpr_ctrl_header"; \
	  exit 1; \
	fi
	$(call cpr_ctrl_sim,$@,tb_cyb_cpr_ctrl_header,$(CPR_CTRL_BUILD)/header,-I$(CPR_CTRL_BUILD)/header)
