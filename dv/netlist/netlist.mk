# Netlist tests of make pnr (dv/netlist/README.rst), included by the top Makefile

NETLIST_DIR := $(PNR_DIR)/netlist
NETLIST_CELLS := $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
	$(PLATFORM_DIR)/verilog/stdcell/empty.v
NETLIST_SEED ?= 1
NETLIST_TIMEOUT ?= $(TEST_TIMEOUT)
PNR_NETLIST_TESTS := pnr-netlist-cyb_ctrl pnr-netlist-front pnr-netlist-bch_lane pnr-netlist-hiho \
	pnr-netlist-soft_stage
PNR_NETLIST_TESTS += pnr-netlist-cyb_cpr_ctrl pnr-netlist-cpr_frame pnr-netlist-cpr_pilot \
	pnr-netlist-cpr_delay pnr-netlist-cpr_bps pnr-netlist-cpr_top

.PHONY: pnr-netlist $(PNR_NETLIST_TESTS) pnr-netlist-table

pnr-netlist:
	@rm -rf $(CHECK_DIR)/pnr-netlist
	-@$(MAKE) --no-print-directory -k $(PNR_NETLIST_TESTS)
	@$(MAKE) --no-print-directory pnr-netlist-table
	@$(RUN_CHECK) --sum pnr-netlist

# Simulation of file list $(1) with top $(2) and the plusargs $(3). The
# wall time and peak memory of the run go to the check's log.
netlist_run = /usr/bin/time -f "run time %e s, peak memory %M kB" \
	$(call netlist_sim_command,$(1),$(2),$(NETLIST_SEED)) $(3)

# ---------------------------------------------------------------------------
# Register block: the layout run's synthesis netlist, renamed and wrapped by
# cyb_ctrl_netlist.sv, under the unit testbench of cyb_ctrl

pnr-netlist-cyb_ctrl:
	@rm -rf $(NETLIST_DIR)/cyb_ctrl
	@mkdir -p $(NETLIST_DIR)/cyb_ctrl
	@sed 's/^module cyb_ctrl(/module cyb_ctrl_netlist(/' $(PNR_DIR)/cyb_ctrl/synth/cyb_ctrl.v \
	  >$(NETLIST_DIR)/cyb_ctrl/cyb_ctrl_netlist.v
	@printf '%s\n' $(abspath $(NETLIST_CELLS)) $(abspath $(NETLIST_DIR)/cyb_ctrl/cyb_ctrl_netlist.v) \
	  +incdir+$(abspath $(RTL_DIR)) +incdir+$(abspath dv/unit/ctrl) \
	  $(abspath $(RTL_DIR)/cyb_pkg.sv $(RTL_DIR)/cyb_reset_sync.sv dv/netlist/cyb_ctrl_netlist.sv \
	    dv/unit/ctrl/ctrl_bench.sv dv/unit/ctrl/tb_cyb_ctrl.sv) >$(NETLIST_DIR)/cyb_ctrl/files.f
	@$(RUN_CHECK) --timeout $(NETLIST_TIMEOUT) pnr-netlist netlist-cyb_ctrl -- bash -c '\
	  $(call netlist_run,$(NETLIST_DIR)/cyb_ctrl/files.f,tb_cyb_ctrl,+seed=$(NETLIST_SEED)) \
	    >$(NETLIST_DIR)/cyb_ctrl/run.log 2>&1; status=$$?; \
	  grep -E "^(PASS|FAIL) |^run time" $(NETLIST_DIR)/cyb_ctrl/run.log; \
	  [[ $$status -eq 0 ]] && grep -q "^PASS " $(NETLIST_DIR)/cyb_ctrl/run.log && \
	    ! grep -q "^FAIL " $(NETLIST_DIR)/cyb_ctrl/run.log'

# ---------------------------------------------------------------------------
# Ingress, descriptor ring and egress together under the front testbench,
# each synthesized here at full size, the size at which make pnr lays it out.

NETLIST_FRONT := cyb_ingress cyb_desc_ring cyb_egress
NETLIST_FRONT_DIR := $(NETLIST_DIR)/front

pnr-netlist-front:
	@rm -rf $(NETLIST_FRONT_DIR)
	@mkdir -p $(NETLIST_FRONT_DIR)
	@$(foreach u,$(NETLIST_FRONT),CHECK_KEEP_GOING=1 $(RUN_CHECK) --timeout $(SYNTH_TIMEOUT) \
	  pnr-netlist synth-netlist-$(u) -- $(call pnr_synth_command,$(u),$(NETLIST_FRONT_DIR)/$(u));)
	@printf '%s\n' $(abspath $(NETLIST_CELLS)) \
	  $(foreach u,$(NETLIST_FRONT),$(abspath $(NETLIST_FRONT_DIR)/$(u)/$(u).v)) \
	  +incdir+$(abspath $(RTL_DIR)) \
	  $(abspath $(RTL_DIR)/cyb_pkg.sv $(RTL_DIR)/cyb_clock_gate.sv $(RTL_DIR)/cyb_reset_sync.sv \
	    $(RTL_DIR)/cyb_sched.sv dv/netlist/netlist_known.sv dv/netlist/front_known.sv \
	    dv/unit/front/tb_front.sv) >$(NETLIST_FRONT_DIR)/files.f
	@$(RUN_CHECK) --timeout $(NETLIST_TIMEOUT) pnr-netlist netlist-front -- bash -c '\
	  $(call netlist_run,$(NETLIST_FRONT_DIR)/files.f,tb_front,+seed=$(NETLIST_SEED)) \
	    >$(NETLIST_FRONT_DIR)/run.log 2>&1; status=$$?; \
	  grep "^run time" $(NETLIST_FRONT_DIR)/run.log; \
	  tail -n 5 $(NETLIST_FRONT_DIR)/run.log; \
	  [[ $$status -eq 0 ]] && grep -q "^PASS front_unit" $(NETLIST_FRONT_DIR)/run.log'

# ---------------------------------------------------------------------------
# Units whose unit tests drive them from C++: the lane and the hard stage.
#
# The RTL unit test runs once more with netlist_record.sv bound to the unit,
# which writes the unit's ports at every falling clock edge. That run must
# pass against the model as usual. netlist_replay.sv then drives the
# netlist with the same inputs from X and compares its control outputs and
# checked data with the RTL's, cycle by cycle. The unit tests' checks stay in
# C++, which the four-state simulator runs in two states only.

NETLIST_TRACE_DIR := $(NETLIST_DIR)/rtl
NETLIST_RECORD := dv/netlist/netlist_record.sv
NETLIST_REPLAY := dv/netlist/netlist_replay.sv

# File list of a replay: $(1) list, $(2) netlist, $(3) testbench
netlist_replay_list = printf '%s\n' $(abspath $(NETLIST_CELLS)) $(abspath $(2)) \
	$(abspath $(RTL_DIR)/cyb_pkg.sv $(NETLIST_REPLAY) $(3)) >$(1)

# Replay check $(1) of trace $(2) on file list $(3) with top $(4)
netlist_replay_check = $(RUN_CHECK) --expect --timeout $(NETLIST_TIMEOUT) pnr-netlist $(1) -- \
	$(call netlist_run,$(3),$(4),+trace=$(abspath $(2)) +name=$(1))

# RTL run that must report "PASS $(2)", in folder $(1), by command $(3)
netlist_trace_run = mkdir -p $(1) && cd $(1) && $(3) >rtl.log 2>&1; status=$$?; \
	grep -E "^(PASS|FAIL) " rtl.log; [[ $$status -eq 0 ]] && grep -qx "PASS $(2)" rtl.log && \
	[[ -s ports.trace ]]

# BCH lane, every phase of its unit test

NETLIST_LANE_DIR := $(NETLIST_DIR)/bch_lane
NETLIST_LANE_SIM := $(NETLIST_TRACE_DIR)/bch_lane/Vtb

$(NETLIST_LANE_SIM): $(BCH_RTL) $(BCH_TB)/tb_bch_lane.cpp $(BCH_DEPS) $(NETLIST_RECORD) \
    dv/netlist/bch_lane_record.sv
	@mkdir -p $(@D)
	@$(BCH_VERILATOR) --top-module cyb_bch_lane -Mdir $(@D) -o Vtb $(BCH_RTL) \
	  $(NETLIST_RECORD) dv/netlist/bch_lane_record.sv \
	  $(abspath $(BCH_TB)/tb_bch_lane.cpp $(BCH_MODEL_SRC)) >$(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; rm -f $@; exit 1; }

pnr-netlist-bch_lane:
	@rm -rf $(NETLIST_LANE_DIR)
	@mkdir -p $(NETLIST_LANE_DIR)
	@CHECK_KEEP_GOING=1 $(RUN_CHECK) --timeout $(SYNTH_TIMEOUT) pnr-netlist synth-netlist-cyb_bch_lane -- \
	  $(call synth_command,cyb_bch_lane,$(NETLIST_LANE_DIR)/synth)
	@CHECK_KEEP_GOING=1 $(RUN_CHECK) --timeout $(NETLIST_TIMEOUT) pnr-netlist trace-bch_lane -- \
	  bash -c '$(MAKE) --no-print-directory $(NETLIST_LANE_SIM) && \
	  $(call netlist_trace_run,$(NETLIST_LANE_DIR)/trace,bch_lane,$(abspath $(NETLIST_LANE_SIM)) $(BCH_RUN_ARGS))'
	@$(call netlist_replay_list,$(NETLIST_LANE_DIR)/files.f,$(NETLIST_LANE_DIR)/synth/cyb_bch_lane.v,\
	  dv/netlist/tb_bch_lane_netlist.sv)
	@$(call netlist_replay_check,netlist-bch_lane,$(NETLIST_LANE_DIR)/trace/ports.trace,\
	  $(NETLIST_LANE_DIR)/files.f,tb_bch_lane_netlist)

# Hard stage: every case of its unit test on the STAGE = 0 netlist, each from
# X, and the all-case run of hiho_stage1 on a STAGE = 1 netlist

NETLIST_HIHO_DIR := $(NETLIST_DIR)/hiho
NETLIST_HIHO_CASES ?= $(HIHO_CASES)
SYNTH_TOP_cyb_hiho_stage1 := cyb_hiho
SYNTH_PARAMS_cyb_hiho_stage1 := STAGE=1

define netlist_hiho_build
$(NETLIST_TRACE_DIR)/hiho_stage$(1)/Vtb_hiho: $(HIHO_RTL) $(HIHO_SRC)/tb_hiho.sv $(HIHO_SRC)/tb_hiho.cpp \
    $(MODEL_LIB) dv/model/cyb_code.h dv/model/cyb_consts.h $(NETLIST_RECORD) dv/netlist/hiho_record.sv
	@mkdir -p $$(@D)
	@$(HIHO_VERILATOR) -GSTAGE=$(1) -Mdir $$(@D) -o Vtb_hiho $(HIHO_RTL) $(HIHO_SRC)/tb_hiho.sv \
	  $(NETLIST_RECORD) dv/netlist/hiho_record.sv \
	  $(abspath $(HIHO_SRC)/tb_hiho.cpp) >$$(@D)/build.log 2>&1 \
	  || { tail -n 30 $$(@D)/build.log; rm -f $$@; exit 1; }
endef
$(eval $(call netlist_hiho_build,0))
$(eval $(call netlist_hiho_build,1))

# RTL run of hiho case $(2) on STAGE $(1) with seed $(3), into folder $(4), named $(5)
netlist_hiho_trace = $(call netlist_trace_run,$(4),$(5),$(abspath \
	$(NETLIST_TRACE_DIR)/hiho_stage$(1)/Vtb_hiho) --case $(2) --name $(5) --seed $(3) \
	--anchor-file $(HIHO_ANCHOR_CASE) +verilator+rand+reset+2 +verilator+seed+$(3))

pnr-netlist-hiho:
	@rm -rf $(NETLIST_HIHO_DIR)
	@mkdir -p $(NETLIST_HIHO_DIR)
	@CHECK_KEEP_GOING=1 $(RUN_CHECK) --timeout $(SYNTH_TIMEOUT) pnr-netlist synth-netlist-cyb_hiho -- \
	  $(call synth_command,cyb_hiho,$(NETLIST_HIHO_DIR)/stage0)
	@CHECK_KEEP_GOING=1 $(RUN_CHECK) --timeout $(SYNTH_TIMEOUT) pnr-netlist synth-netlist-cyb_hiho_stage1 -- \
	  $(call synth_command,cyb_hiho_stage1,$(NETLIST_HIHO_DIR)/stage1)
	@$(call netlist_replay_list,$(NETLIST_HIHO_DIR)/stage0/files.f,$(NETLIST_HIHO_DIR)/stage0/cyb_hiho.v,\
	  dv/netlist/tb_hiho_netlist.sv)
	@$(call netlist_replay_list,$(NETLIST_HIHO_DIR)/stage1/files.f,$(NETLIST_HIHO_DIR)/stage1/cyb_hiho.v,\
	  dv/netlist/tb_hiho_netlist.sv)
	@CHECK_KEEP_GOING=1 $(RUN_CHECK) --timeout $(NETLIST_TIMEOUT) pnr-netlist build-trace-hiho -- \
	  $(MAKE) --no-print-directory $(foreach s,0 1,$(NETLIST_TRACE_DIR)/hiho_stage$(s)/Vtb_hiho)
	@$(foreach c,$(NETLIST_HIHO_CASES),\
	  CHECK_KEEP_GOING=1 $(RUN_CHECK) --timeout $(NETLIST_TIMEOUT) pnr-netlist trace-hiho_$(c) -- \
	    bash -c '$(call netlist_hiho_trace,0,$(c),$(HIHO_SEED),$(NETLIST_HIHO_DIR)/$(c),hiho_$(c))'; \
	  CHECK_KEEP_GOING=1 $(call netlist_replay_check,netlist-hiho_$(c),$(NETLIST_HIHO_DIR)/$(c)/ports.trace,\
	    $(NETLIST_HIHO_DIR)/stage0/files.f,tb_hiho_netlist);)
	@CHECK_KEEP_GOING=1 $(RUN_CHECK) --timeout $(NETLIST_TIMEOUT) pnr-netlist trace-hiho_stage1 -- \
	  bash -c '$(call netlist_hiho_trace,1,all,$(HIHO_SEED_STAGE1),$(NETLIST_HIHO_DIR)/stage1_all,hiho_stage1)'
	@$(call netlist_replay_check,netlist-hiho_stage1,$(NETLIST_HIHO_DIR)/stage1_all/ports.trace,\
	  $(NETLIST_HIHO_DIR)/stage1/files.f,tb_hiho_netlist)

# Soft stage at four lanes, composed of its synthesized parts: the stage
# with its slices and lanes as black boxes, then one netlist each of the LRP
# codeword slice, the selector slice and the lane, which the stage's netlist
# instantiates 12, 12 and 48 times. As one run, synthesis would hold some
# 3.8 million cells.

NETLIST_SOFT_DIR := $(NETLIST_DIR)/soft_stage
NETLIST_SOFT_LANES := 4
NETLIST_SOFT_GROUPS ?= 3000
NETLIST_SOFT_RESET_AT ?= 1500
NETLIST_SOFT_SEED ?= 13
NETLIST_SOFT_SIM := $(NETLIST_TRACE_DIR)/soft_lanes$(NETLIST_SOFT_LANES)/Vtb_soft
NETLIST_SOFT_PARTS := cyb_soft_stage_lanes4 cyb_lrp_codeword cyb_select_codeword_lanes4 cyb_bch_lane

SYNTH_TOP_cyb_soft_stage_lanes4 := cyb_soft_stage
SYNTH_PARAMS_cyb_soft_stage_lanes4 := LANES=$(NETLIST_SOFT_LANES)
SYNTH_BLACKBOX_cyb_soft_stage_lanes4 := cyb_lrp_codeword cyb_select_codeword cyb_bch_lane
SYNTH_TOP_cyb_select_codeword_lanes4 := cyb_select_codeword
SYNTH_PARAMS_cyb_select_codeword_lanes4 := LANES=$(NETLIST_SOFT_LANES)

netlist_part = $(NETLIST_SOFT_DIR)/$(1)/$(or $(SYNTH_TOP_$(1)),$(1)).v

$(NETLIST_SOFT_SIM): $(SOFT_RTL) $(SOFT_SRC)/tb_soft.sv $(SOFT_SRC)/tb_soft.cpp $(SOFT_SRC)/soft.vlt \
    $(SOFT_MODEL_LIB) $(RTL_DIR)/cyb_assert.svh $(NETLIST_RECORD) dv/netlist/soft_stage_record.sv
	@mkdir -p $(@D)
	@$(VERILATOR) --cc --exe --build --hierarchical -j $(JOBS) --assert \
	  --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_soft -GLANES=$(NETLIST_SOFT_LANES) -GSTAGE=0 \
	  -Mdir $(@D) -o Vtb_soft $(SOFT_SRC)/soft.vlt \
	  -CFLAGS "-O1 -std=c++17 -I$(abspath $(SOFT_MODEL_SRC)) -DSOFT_LANES=$(NETLIST_SOFT_LANES) -DSOFT_STAGE=0" \
	  -LDFLAGS "$(abspath $(SOFT_MODEL_LIB))" \
	  +incdir+$(RTL_DIR) $(SOFT_RTL) $(SOFT_SRC)/tb_soft.sv \
	  $(NETLIST_RECORD) dv/netlist/soft_stage_record.sv \
	  $(abspath $(SOFT_SRC)/tb_soft.cpp) >$(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; rm -f $@; exit 1; }

# The stage's netlist keeps the selector's lane count as an instance
# parameter, which the selector's own netlist no longer has.
pnr-netlist-soft_stage:
	@rm -rf $(NETLIST_SOFT_DIR)
	@mkdir -p $(NETLIST_SOFT_DIR)
	@$(foreach u,$(NETLIST_SOFT_PARTS),CHECK_KEEP_GOING=1 $(RUN_CHECK) --timeout $(SYNTH_TIMEOUT) \
	  pnr-netlist synth-netlist-$(u) -- $(call synth_command,$(u),$(NETLIST_SOFT_DIR)/$(u));)
	@sed "s/cyb_select_codeword #(.LANES(32'h0*$(NETLIST_SOFT_LANES)))/cyb_select_codeword/" \
	  $(call netlist_part,cyb_soft_stage_lanes4) >$(NETLIST_SOFT_DIR)/cyb_soft_stage.v || true
	@$(call netlist_replay_list,$(NETLIST_SOFT_DIR)/files.f,$(NETLIST_SOFT_DIR)/cyb_soft_stage.v \
	  $(foreach u,$(filter-out cyb_soft_stage_lanes4,$(NETLIST_SOFT_PARTS)),$(call netlist_part,$(u))),\
	  dv/netlist/tb_soft_stage_netlist.sv)
	@CHECK_KEEP_GOING=1 $(RUN_CHECK) --timeout $(NETLIST_TIMEOUT) pnr-netlist trace-soft_stage -- \
	  bash -c '$(MAKE) --no-print-directory $(NETLIST_SOFT_SIM) && \
	  $(call netlist_trace_run,$(NETLIST_SOFT_DIR)/trace,soft_lanes$(NETLIST_SOFT_LANES),\
	    $(abspath $(NETLIST_SOFT_SIM)) --name soft_lanes$(NETLIST_SOFT_LANES) --seed $(NETLIST_SOFT_SEED) \
	    --groups $(NETLIST_SOFT_GROUPS) --reset-at $(NETLIST_SOFT_RESET_AT) \
	    +verilator+seed+$(NETLIST_SOFT_SEED))'
	@$(call netlist_replay_check,netlist-soft_stage,$(NETLIST_SOFT_DIR)/trace/ports.trace,\
	  $(NETLIST_SOFT_DIR)/files.f,tb_soft_stage_netlist)

# ---------------------------------------------------------------------------
# Carrier recovery register block: the layout run's synthesis netlist,
# renamed and wrapped by cpr_ctrl_netlist.sv, under the unit testbench of
# cyb_cpr_ctrl. The bench loads two counters by force, and the wrapper
# passes those loads to the netlist's flops by the forces that
# cpr_ctrl_loads.awk writes.

NETLIST_CPR_CTRL_DIR := $(NETLIST_DIR)/cyb_cpr_ctrl

pnr-netlist-cyb_cpr_ctrl:
	@rm -rf $(NETLIST_CPR_CTRL_DIR)
	@mkdir -p $(NETLIST_CPR_CTRL_DIR)
	@sed 's/^module cyb_cpr_ctrl(/module cyb_cpr_ctrl_netlist(/' \
	  $(PNR_DIR)/cyb_cpr_ctrl/synth/cyb_cpr_ctrl.v >$(NETLIST_CPR_CTRL_DIR)/cyb_cpr_ctrl_netlist.v
	@CHECK_KEEP_GOING=1 $(RUN_CHECK) pnr-netlist loads-cyb_cpr_ctrl -- bash -c '\
	  awk -f dv/netlist/cpr_ctrl_loads.awk $(NETLIST_CPR_CTRL_DIR)/cyb_cpr_ctrl_netlist.v \
	    >$(NETLIST_CPR_CTRL_DIR)/cpr_ctrl_loads.svh'
	@printf '%s\n' $(abspath $(NETLIST_CELLS)) $(abspath $(NETLIST_CPR_CTRL_DIR)/cyb_cpr_ctrl_netlist.v) \
	  +incdir+$(abspath $(RTL_DIR)) +incdir+$(abspath dv/cpr/unit/ctrl) +incdir+$(abspath $(NETLIST_CPR_CTRL_DIR)) \
	  $(abspath $(RTL_DIR)/cyb_cpr_pkg.sv $(RTL_DIR)/cyb_reset_sync.sv dv/netlist/cpr_ctrl_netlist.sv \
	    dv/cpr/unit/ctrl/cpr_ctrl_tb_pkg.sv dv/cpr/unit/ctrl/cpr_ctrl_bench.sv \
	    dv/cpr/unit/ctrl/tb_cyb_cpr_ctrl.sv) >$(NETLIST_CPR_CTRL_DIR)/files.f
	@$(RUN_CHECK) --timeout $(NETLIST_TIMEOUT) pnr-netlist netlist-cyb_cpr_ctrl -- bash -c '\
	  $(call netlist_run,$(NETLIST_CPR_CTRL_DIR)/files.f,tb_cyb_cpr_ctrl,+seed=$(NETLIST_SEED)) \
	    >$(NETLIST_CPR_CTRL_DIR)/run.log 2>&1; status=$$?; \
	  grep -E "^(PASS|FAIL) |^run time" $(NETLIST_CPR_CTRL_DIR)/run.log; \
	  [[ $$status -eq 0 ]] && grep -q "^PASS " $(NETLIST_CPR_CTRL_DIR)/run.log && \
	    ! grep -q "^FAIL " $(NETLIST_CPR_CTRL_DIR)/run.log'

# ---------------------------------------------------------------------------
# Carrier recovery units under their C++ unit tests: the framer, the pilot
# detector, the delay line, and the seven metrics with the estimator.
#
# Each bench top (tb_<unit>) is built once more with cpr_<unit>_record.sv
# bound to it, and tb_cpr_<unit>_netlist.sv instantiates the same bench top
# over the netlists, so the framer keeps its clock gate from the bench. The
# benches drive while the clock is high, so the replay compares before each
# edge. The framer and pilot detector are the layout runs' netlists. The
# delay line, the metric and the estimator are synthesized here at full
# size, because the benches run 112 lanes.

NETLIST_CPR_UNITS := frame pilot delay bps
NETLIST_CPR_FLAGS_frame := -I$(abspath dv/cpr/unit/frame)
NETLIST_CPR_FLAGS_pilot := -I$(abspath dv/cpr/unit/frame)
NETLIST_CPR_ARGS_frame = --seed $(CPR_FRAME_SEED) --random $(CPR_FRAME_RANDOM)
NETLIST_CPR_ARGS_pilot = --seed $(CPR_PILOT_SEED) --random $(CPR_PILOT_RANDOM)
NETLIST_CPR_ARGS_delay = --seed $(CPR_DELAY_SEED) --runs $(CPR_DELAY_RUNS) --cycles $(CPR_DELAY_CYCLES)
NETLIST_CPR_ARGS_bps = --seed $(CPR_BPS_SEED) --runs $(CPR_BPS_RUNS) --cycles $(CPR_BPS_CYCLES)
NETLIST_CPR_SEED_frame = $(CPR_FRAME_SEED)
NETLIST_CPR_SEED_pilot = $(CPR_PILOT_SEED)
NETLIST_CPR_SEED_delay = $(CPR_DELAY_SEED)
NETLIST_CPR_SEED_bps = $(CPR_BPS_SEED)
NETLIST_CPR_RTL_frame = $(CPR_FRAME_RTL)
NETLIST_CPR_RTL_pilot = $(CPR_PILOT_RTL)
NETLIST_CPR_RTL_delay = $(CPR_DELAY_RTL)
NETLIST_CPR_RTL_bps = $(CPR_BPS_RTL)
NETLIST_CPR_SOURCES_frame := $(RTL_DIR)/cyb_clock_gate.sv

netlist_cpr_sim = $(NETLIST_TRACE_DIR)/cpr_$(1)/Vtb_$(1)
netlist_cpr_synth = $(NETLIST_DIR)/cpr_$(1)/$(2)/$(2).v
NETLIST_CPR_NETLISTS_frame = $(PNR_DIR)/cyb_cpr_frame/synth/cyb_cpr_frame.v
NETLIST_CPR_NETLISTS_pilot = $(PNR_DIR)/cyb_cpr_pilot/synth/cyb_cpr_pilot.v
NETLIST_CPR_NETLISTS_delay = $(call netlist_cpr_synth,delay,cyb_cpr_delay)
NETLIST_CPR_NETLISTS_bps = $(call netlist_cpr_synth,bps,cyb_cpr_metric) \
	$(call netlist_cpr_synth,bps,cyb_cpr_estimate)
NETLIST_CPR_SYNTH_delay := cyb_cpr_delay
NETLIST_CPR_SYNTH_bps := cyb_cpr_metric cyb_cpr_estimate

define netlist_cpr_build
$(call netlist_cpr_sim,$(1)): $$(NETLIST_CPR_RTL_$(1)) $(wildcard $(RTL_DIR)/cyb_cpr_*.sv) \
    dv/cpr/unit/$(1)/tb_$(1).sv dv/cpr/unit/$(1)/tb_$(1).cpp $(NETLIST_RECORD) \
    dv/netlist/cpr_$(1)_record.sv dv/netlist/cpr_ports.svh
	@mkdir -p $$(@D)
	@$(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_$(1) +incdir+$(RTL_DIR) +incdir+dv/netlist \
	  -y $(RTL_DIR) -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" \
	  -CFLAGS "-O1 -std=c++17 $(NETLIST_CPR_FLAGS_$(1))" -Mdir $$(@D) -o Vtb_$(1) \
	  $$(NETLIST_CPR_RTL_$(1)) dv/cpr/unit/$(1)/tb_$(1).sv $(NETLIST_RECORD) dv/netlist/cpr_$(1)_record.sv \
	  $(abspath dv/cpr/unit/$(1)/tb_$(1).cpp) >$$(@D)/build.log 2>&1 \
	  || { tail -n 30 $$(@D)/build.log; rm -f $$@; exit 1; }

pnr-netlist-cpr_$(1):
	@rm -rf $(NETLIST_DIR)/cpr_$(1)
	@mkdir -p $(NETLIST_DIR)/cpr_$(1)
	@$$(foreach u,$$(NETLIST_CPR_SYNTH_$(1)),CHECK_KEEP_GOING=1 $(RUN_CHECK) --timeout $(SYNTH_TIMEOUT) \
	  pnr-netlist synth-netlist-$$(u) -- $$(call synth_command,$$(u),$(NETLIST_DIR)/cpr_$(1)/$$(u));)
	@printf '%s\n' $(abspath $(NETLIST_CELLS)) $$(abspath $$(NETLIST_CPR_NETLISTS_$(1))) \
	  +incdir+$(abspath $(RTL_DIR)) +incdir+$(abspath dv/netlist) \
	  $(abspath $(RTL_DIR)/cyb_cpr_pkg.sv $(NETLIST_REPLAY) $(NETLIST_CPR_SOURCES_$(1)) \
	    dv/cpr/unit/$(1)/tb_$(1).sv dv/netlist/tb_cpr_$(1)_netlist.sv) >$(NETLIST_DIR)/cpr_$(1)/files.f
	@CHECK_KEEP_GOING=1 $(RUN_CHECK) --timeout $(NETLIST_TIMEOUT) pnr-netlist trace-cpr_$(1) -- \
	  bash -c '$(MAKE) --no-print-directory $(call netlist_cpr_sim,$(1)) && \
	  $$(call netlist_trace_run,$(NETLIST_DIR)/cpr_$(1)/trace,cpr_$(1),\
	    $(abspath $(call netlist_cpr_sim,$(1))) --name cpr_$(1) $$(NETLIST_CPR_ARGS_$(1)) \
	    +verilator+rand+reset+2 +verilator+seed+$$(NETLIST_CPR_SEED_$(1)))'
	@$$(call netlist_replay_check,netlist-cpr_$(1),$(NETLIST_DIR)/cpr_$(1)/trace/ports.trace,\
	  $(NETLIST_DIR)/cpr_$(1)/files.f,tb_cpr_$(1)_netlist)
endef
$(foreach u,$(NETLIST_CPR_UNITS),$(eval $(call netlist_cpr_build,$(u))))

# ---------------------------------------------------------------------------
# Carrier recovery top at full size: one synthesis run of cyb_cpr, and one
# top-level test recorded at the pins of the RTL and replayed on the netlist
# from X. The harness drives while the clock is low, so the comparison
# follows each edge. Synthesis and the replay each run under
# /usr/bin/time, whose last line in the check's log gives the peak memory.

NETLIST_CPR_TOP_DIR := $(NETLIST_DIR)/cpr_top
NETLIST_CPR_TOP_TEST ?= cpr_top_jump_double
NETLIST_CPR_TOP_SIM := $(NETLIST_TRACE_DIR)/cpr_top/Vcyb_cpr_top

$(NETLIST_CPR_TOP_SIM): $(CPR_HARNESS_LIST) $(CPR_HARNESS_RTL) $(CPR_HARNESS_VLT) $(CPR_HARNESS_SRCS) \
    $(CPR_HARNESS_HDRS) $(CPR_MODEL_LIB) $(NETLIST_RECORD) dv/netlist/cpr_top_record.sv \
    dv/netlist/cpr_ports.svh
	@mkdir -p $(@D)
	@$(VERILATOR) --cc --exe --build -j $(JOBS) --top-module cyb_cpr --assert --x-assign unique \
	  --x-initial unique --hierarchical -MAKEFLAGS "$(CPR_HARNESS_OPT)" -Wno-fatal -Wno-lint -Wno-style \
	  -Mdir $(@D)/obj -o $(abspath $@) -I$(abspath $(dir $(CPR_HARNESS_LIST))) -I$(abspath dv/netlist) \
	  $(CPR_HARNESS_VLT) -F $(CPR_HARNESS_LIST) $(NETLIST_RECORD) dv/netlist/cpr_top_record.sv \
	  -CFLAGS "-std=c++17 -I$(abspath $(CPR_HARNESS_SRC)) -I$(abspath $(CPR_HARNESS_MODEL))" \
	  -LDFLAGS "$(abspath $(CPR_MODEL_LIB))" $(abspath $(CPR_HARNESS_SRCS)) >$(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; rm -f $@; exit 1; }

pnr-netlist-cpr_top:
	@rm -rf $(NETLIST_CPR_TOP_DIR)
	@mkdir -p $(NETLIST_CPR_TOP_DIR)
	@CHECK_KEEP_GOING=1 $(RUN_CHECK) --timeout $(SYNTH_TIMEOUT) pnr-netlist synth-netlist-cyb_cpr -- \
	  /usr/bin/time -f "run time %e s, peak memory %M kB" \
	  $(call synth_command,cyb_cpr,$(NETLIST_CPR_TOP_DIR)/synth)
	@printf '%s\n' $(abspath $(NETLIST_CELLS)) $(abspath $(NETLIST_CPR_TOP_DIR)/synth/cyb_cpr.v) \
	  +incdir+$(abspath dv/netlist) $(abspath $(RTL_DIR)/cyb_cpr_pkg.sv $(NETLIST_REPLAY) \
	    dv/netlist/tb_cpr_top_netlist.sv) >$(NETLIST_CPR_TOP_DIR)/files.f
	@CHECK_KEEP_GOING=1 $(RUN_CHECK) --timeout $(NETLIST_TIMEOUT) pnr-netlist trace-cpr_top -- \
	  bash -c '$(MAKE) --no-print-directory $(NETLIST_CPR_TOP_SIM) && \
	  $(call netlist_trace_run,$(NETLIST_CPR_TOP_DIR)/trace,$(NETLIST_CPR_TOP_TEST),\
	    $(abspath $(NETLIST_CPR_TOP_SIM)) +test=$(NETLIST_CPR_TOP_TEST) +seed=$(CPR_HARNESS_SEED))'
	@$(call netlist_replay_check,netlist-cpr_top,$(NETLIST_CPR_TOP_DIR)/trace/ports.trace,\
	  $(NETLIST_CPR_TOP_DIR)/files.f,tb_cpr_top_netlist)

# ---------------------------------------------------------------------------
# Table of the replays and simulator runs from their check logs

pnr-netlist-table:
	@mkdir -p $(NETLIST_DIR)
	@{ printf 'check\tcycles\tresult\tseconds\tpeak_kB\n'; \
	  for result in $(CHECK_DIR)/pnr-netlist/netlist-*.result; do \
	    [[ -e $$result ]] || continue; \
	    name=$$(basename $$result .result); log=$${result%.result}.log; \
	    cycles=$$(sed -n "s/^$$name: \([0-9]*\) cycles.*/\1/p" $$log | head -n 1); \
	    usage=$$(sed -n 's/^run time \([0-9.]*\) s, peak memory \([0-9]*\) kB$$/\1\t\2/p' $$log | tail -n 1); \
	    printf '%s\t%s\t%s\t%s\n' $$name "$${cycles:--}" $$(<$$result) "$${usage:--	-}"; \
	  done; } >$(NETLIST_DIR)/summary.tsv
	@column -t -s $$'\t' $(NETLIST_DIR)/summary.tsv
