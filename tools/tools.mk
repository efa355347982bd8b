# Commands of the team's tools, included by the top Makefile
#
# The Makefile calls only the macros below, so a change of tools stays in
# this folder. Which tool runs each step is listed in tools/README.rst.

# Design-rule elaboration of the whole design: $(1) top, $(2) TP_LANES or empty for
# a top without that parameter, $(3) file list. The clock gate holds a latch by
# design and stays a black box.
elab_command = gatesyn lint --top $(1) $(if $(2),-G TP_LANES=$(2)) --rules chip --no-latches \
	--blackbox $(CLOCK_GATE) -F $(3)

# Synthesis and slow-corner timing of one unit or part: $(1) name, $(2) output folder
synth_command = gatesyn tools/synth.tcl name=$(1) top=$(or $(SYNTH_TOP_$(1)),$(1)) out=$(2) \
	rtl=$(RTL_DIR) "top_file=$(SYNTH_TOP_FILE_$(1))" "blackbox=$(SYNTH_BLACKBOX_$(1))" \
	"files=$(SYNTH_FILES)" "libs=$(SLOW_LIBS)" "dont_use=$(DONT_USE_CELLS)" \
	"sdc=$(call synth_constraints,$(1))" "resets=$(call synth_resets,$(1))" \
	"params=$(SYNTH_PARAMS_$(1))" "memory_bits=$(SYNTH_MEMORY_BITS_$(1))" threads=$(JOBS) \
	"gate_cells=$(CLOCK_GATE_CELLS)" clock_gating=$(or $(SYNTH_CLOCK_GATING_$(1)),off)

# Four-state simulation of a testbench: $(1) file list, $(2) top, $(3) seed
sim_command = poppy sim -F $(1) --top $(2) --seed $(3)

# Version lines, for tools/README.rst
tool_versions = gatesyn --version; laypnr -version; poppy --version; eqcheck --version

# Synthesis for layout at the layout size, with the inner stages that guide
# eqcheck: $(1) unit, $(2) output folder
pnr_synth_command = gatesyn tools/synth.tcl top=$(1) out=$(2) rtl=$(RTL_DIR) \
	"top_file=$(PNR_TOP_FILE_$(1))" \
	"files=$(SYNTH_FILES)" "libs=$(SLOW_LIBS)" "dont_use=$(DONT_USE_CELLS)" \
	"sdc=$(call synth_constraints,$(1))" "resets=$(call synth_resets,$(1))" \
	"params=$(PNR_PARAMS_$(1))" "memory_bits=$(SYNTH_MEMORY_BITS_$(1))" threads=$(JOBS) \
	"gate_cells=$(CLOCK_GATE_CELLS)" clock_gating=$(or $(SYNTH_CLOCK_GATING_$(1)),off) \
	stages=$(2)/stages

# Layout of one unit by laypnr under the stock OpenROAD-flow-scripts:
# $(1) unit, $(2) netlist, $(3) work folder. MAKEFLAGS is cleared so that
# the flow's own make sees none of our variables.
LAYPNR ?= $(shell command -v laypnr)
layout_command = env MAKEFLAGS= /usr/bin/time -f %e -o $(3)/layout_seconds \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) PNR_CONFIG_DIR=$(abspath $(dir $(PNR_CONFIG))) \
	PNR_UNIT=$(1) PNR_NETLIST=$(abspath $(2)) PNR_WORK=$(abspath $(3)) \
	PNR_UTILIZATION=$(PNR_UTILIZATION_$(1)) PNR_DENSITY=$(PNR_DENSITY_$(1)) \
	PNR_DENSE_PINS=$(PNR_DENSE_PINS_$(1)) \
	OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES)

# Sign-off check of one layout from its reports: $(1) unit, $(2) work folder
layout_check_command = $(PYTHON) tools/pnr_check.py --unit $(1) --work $(2) \
	--size "$(or $(PNR_PARAMS_$(1)),whole)" --table $(2)/row.tsv

# Equivalence of the routed netlist and the RTL: $(1) unit, $(2) work folder
equiv_command = tools/pnr_equiv.sh $(1) $(abspath $(2)) $(abspath $(RTL_DIR)) \
	"$(PNR_PARAMS_$(1))" "$(abspath $(SYNTH_FILES))" "$(SLOW_LIBS)" \
	"$(abspath $(or $(PNR_TOP_FILE_$(1)),$(RTL_DIR)/$(1).sv))" \
	$(call equiv_seconds,$(1)) $(EQUIV_THREADS)

# Four-state simulation of a gate netlist, from X and with the cells'
# timing paths and checks off: $(1) file list, $(2) top, $(3) seed
netlist_sim_command = poppy sim -nospecify --timescale 1ns/1ps -F $(1) --top $(2) --seed $(3)

# Equivalence of a mutated copy and the RTL: $(1) unit, $(2) work folder,
# $(3) the copy's rtl/, $(4) parameters
mutant_equiv_command = tools/mutant_equiv.sh $(1) $(2) $(RTL_DIR) $(3) "$(4)" \
	"$(notdir $(PKG_FILES) $(CPR_PKG_FILES)) asap7/$(CLOCK_GATE).sv" "$(SLOW_LIBS)"
