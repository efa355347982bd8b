# cyb_ctrl unit tests: the register block against its testbench model at two
# sizes, and the software header against the register block
#
#   make test-ctrl          all three, or each: ctrl_unit_tp93 ctrl_unit_tp4 ctrl_header

RTL_DIR ?= rtl
BUILD_DIR ?= build
PYTHON ?= python3
VERILATOR ?= verilator

CTRL_DIR := dv/unit/ctrl
CTRL_BUILD := $(BUILD_DIR)/ctrl
CTRL_HEADER := sw/cyb_sdfec_regs.h
CTRL_RTL = $(RTL_DIR)/cyb_pkg.sv $(RTL_DIR)/cyb_reset_sync.sv $(RTL_DIR)/cyb_ctrl.sv
CTRL_SEED ?= 1
CTRL_TIMEOUT ?= 900
CTRL_VFLAGS := --binary --timing --timescale 1ns/1ps --assert -j 3 -Wno-fatal --x-assign unique --x-initial unique \
	-I$(RTL_DIR) -I$(CTRL_DIR)

TESTS += ctrl_unit_tp93 ctrl_unit_tp4 ctrl_header

.PHONY: test-ctrl ctrl_unit_tp93 ctrl_unit_tp4 ctrl_header

test-ctrl:
	@status=0; \
	for check in ctrl_unit_tp93 ctrl_unit_tp4 ctrl_header; do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $$check || status=1; \
	done; \
	exit $$status

# Builds and runs one testbench: $(1) check, $(2) top, $(3) folder, $(4)
# further Verilator options. The check passes when the run ends cleanly,
# prints PASS lines and no FAIL line.
define ctrl_sim
	@mkdir -p $(3); rm -f $(3)/run.log; \
	if $(VERILATOR) $(CTRL_VFLAGS) --top-module $(2) --Mdir $(3) -o sim $(4) $(CTRL_RTL) \
	    $(CTRL_DIR)/ctrl_bench.sv $(CTRL_DIR)/$(2).sv >$(3)/build.log 2>&1; then \
	  timeout $(CTRL_TIMEOUT) $(3)/sim +seed=$(CTRL_SEED) +verilator+seed+$(CTRL_SEED) \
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

ctrl_unit_tp93:
	$(call ctrl_sim,$@,tb_cyb_ctrl,$(CTRL_BUILD)/unit_tp93,-GTP_LANES=93)

ctrl_unit_tp4:
	$(call ctrl_sim,$@,tb_cyb_ctrl,$(CTRL_BUILD)/unit_tp4,-GTP_LANES=4)

# The header must compile as C and C++, and its table drives the check.
ctrl_header:
	@mkdir -p $(CTRL_BUILD)/header; \
	if printf '#include "cyb_sdfec_regs.h"\n' | \
	    $(CC) -x c -std=c99 -Wall -Wextra -pedantic -Werror -Isw -fsyntax-only - && \
	  printf '#include "cyb_sdfec_regs.h"\n' | \
	    $(CXX) -x c++ -std=c++11 -Wall -Wextra -pedantic -Werror -Isw -fsyntax-only - && \
	  $(PYTHON) $(CTRL_DIR)/header_table.py $(CTRL_HEADER) \
	    $(CTRL_BUILD)/header/cyb_sdfec_regs.svh; then \
	  echo "PASS ctrl_header_parse"; \
	else \
	  echo "FAIL ctrl_header_parse"; \
	  echo "FAIL ctrl_header"; \
	  exit 1; \
	fi
	$(call ctrl_sim,$@,tb_cyb_ctrl_header,$(CTRL_BUILD)/header,-GTP_LANES=93 -I$(CTRL_BUILD)/header)
