# Soft stage unit test: cyb_soft_stage against the model's codeword decoder
#
# make test-soft runs every configuration below. Each test prints
# "PASS soft_<name>" or "FAIL soft_<name>".

SOFT_SRC := dv/unit/soft
SOFT_BUILD := $(BUILD_DIR)/soft
SOFT_MODEL_SRC := dv/model
SOFT_MODEL_LIB := $(BUILD_DIR)/model/libcybmodel.a
SOFT_RTL := $(addprefix $(RTL_DIR)/,cyb_pkg.sv cyb_pattern_pkg.sv cyb_clock_gate.sv \
	cyb_bch_lane.sv cyb_bch.sv cyb_synd432.sv cyb_locator_rom.sv cyb_lrp_sort.sv \
	cyb_lrp_codeword.sv cyb_lrp.sv cyb_select_lane.sv cyb_select_extrinsic.sv \
	cyb_select_codeword.sv cyb_select.sv cyb_soft_stage.sv)

# name: LANES, STAGE, seed, groups, tick of a reset in mid-stream. The
# 4-lane build is the cheapest that still has every lane path, so the LRP
# finder's and selector's mutants run on it.
SOFT_TESTS := soft_lanes4 soft_lanes16 soft_lanes93
SOFT_CONFIG_soft_lanes4 := 4 1 13 3000 1500
SOFT_CONFIG_soft_lanes16 := 16 2 11 3000 1500
SOFT_CONFIG_soft_lanes93 := 93 0 12 1200 600

# The 93-lane build takes most of the unit's build time, so it runs with the
# other full-size sets in make test-full-size.
TESTS += soft_lanes16
FULL_SIZE_TESTS += soft_lanes93

.PHONY: test-soft $(SOFT_TESTS)

test-soft: $(SOFT_TESTS)

soft_config = $(word $(2),$(SOFT_CONFIG_$(1)))

# One simulator build per LANES and STAGE, at C++ optimization $(3). The
# files are listed in order, because the blocks of a hierarchical build are
# read apart.
define soft_build
$(SOFT_BUILD)/lanes$(1)_stage$(2)/Vtb_soft: $(SOFT_RTL) $(SOFT_SRC)/tb_soft.sv $(SOFT_SRC)/tb_soft.cpp \
    $(SOFT_SRC)/soft.vlt $(SOFT_MODEL_LIB) $(RTL_DIR)/cyb_assert.svh
	@mkdir -p $$(dir $$@)
	@echo "building $$@"
	@$(VERILATOR) --cc --exe --build --hierarchical -j $(JOBS) --assert \
	  --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_soft -GLANES=$(1) -GSTAGE=$(2) \
	  -Mdir $$(dir $$@) -o Vtb_soft $(SOFT_SRC)/soft.vlt \
	  -MAKEFLAGS "OPT_FAST=$(3) OPT_SLOW=$(3) OPT_GLOBAL=$(3)" \
	  -CFLAGS "$(3) -std=c++17 -I$(abspath $(SOFT_MODEL_SRC)) -DSOFT_LANES=$(1) -DSOFT_STAGE=$(2)" \
	  -LDFLAGS "$(abspath $(SOFT_MODEL_LIB))" \
	  +incdir+$(RTL_DIR) $(SOFT_RTL) \
	  $(SOFT_SRC)/tb_soft.sv $(abspath $(SOFT_SRC)/tb_soft.cpp) >$$(dir $$@)build.log 2>&1 \
	  || { tail -n 40 $$(dir $$@)build.log; exit 1; }
endef

# At -O0 the 4-lane build takes about a third less CPU time and its test
# runs in under a minute.
$(eval $(call soft_build,4,1,-O0))
$(eval $(call soft_build,16,2,-O1))
$(eval $(call soft_build,93,0,-O1))

# A crash or a failed assertion also reads as a failure. A build error fails
# the test too, but without the line that the mutant runner counts as a kill.
$(SOFT_TESTS): soft_%:
	@$(MAKE) -s --no-print-directory \
	  $(SOFT_BUILD)/lanes$(call soft_config,$@,1)_stage$(call soft_config,$@,2)/Vtb_soft \
	  || { echo "FAIL $@: the build failed"; exit 1; }
	@cd $(SOFT_BUILD)/lanes$(call soft_config,$@,1)_stage$(call soft_config,$@,2) && \
	  ./Vtb_soft --name $@ --seed $(call soft_config,$@,3) --groups $(call soft_config,$@,4) \
	  --reset-at $(call soft_config,$@,5) +verilator+seed+$(call soft_config,$@,3) >$@.log 2>&1; \
	  status=$$?; cat $@.log; \
	  if [[ $$status -ne 0 ]] && ! grep -qx "FAIL $@" $@.log; then echo "FAIL $@"; fi; \
	  exit $$status

# binaries that make test builds before it runs the tests in parallel
TEST_BUILDS += $(SOFT_BUILD)/lanes16_stage2/Vtb_soft
