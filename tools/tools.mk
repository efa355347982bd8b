# Commands of the team's tools, included by the top Makefile
#
# The Makefile calls only the macros below, so a change of tools stays in
# this folder. Which tool runs each step is listed in tools/README.rst.

# Design-rule elaboration of the whole design: $(1) top, $(2) TP_LANES, $(3) file list.
# The clock gate holds a latch by design and stays a black box.
elab_command = gatesyn lint --top $(1) -G TP_LANES=$(2) --rules chip --no-latches \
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
