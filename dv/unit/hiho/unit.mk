# Hard stage unit test: cyb_hiho against the model's hard decoder
#
# make test-hiho runs every case. Each test prints "PASS hiho_<name>" or
# "FAIL hiho_<name>". The cases run on a STAGE = 0 build, and hiho_stage1
# runs them all once more on a STAGE = 1 build with another seed.

HIHO_SRC := dv/unit/hiho
HIHO_BUILD := $(BUILD_DIR)/hiho
HIHO_RTL = $(addprefix $(RTL_DIR)/,cyb_pkg.sv cyb_pattern_pkg.sv cyb_clock_gate.sv \
	cyb_synd432.sv cyb_bch_lane.sv cyb_hiho.sv)

HIHO_CASES := random degrees all_zero zero_syndrome edge_positions shortened \
	low_degree_mismatch chain_forbidden disabled bypass invalid mixed reset hold anchor \
	anchor_random anchor_staircase anchor_edges
HIHO_TESTS := $(addprefix hiho_,$(HIHO_CASES)) hiho_stage1
HIHO_SEED := 1
HIHO_SEED_STAGE1 := 2

TESTS += $(HIHO_TESTS)

.PHONY: test-hiho $(HIHO_TESTS)

test-hiho: $(HIHO_TESTS)

# The C++ compile takes most of the time and every case runs in seconds
# unoptimized, so we build with -O0: about half the build time of -O2.
HIHO_VERILATOR = $(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique \
	--x-initial unique -Wno-fatal -Wno-lint -Wno-style --top-module tb_hiho \
	-CFLAGS "-O0 -std=c++17 -I$(abspath dv/model)" -LDFLAGS "$(abspath $(MODEL_LIB))" \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" +incdir+$(RTL_DIR)

# One simulator build per STAGE
define hiho_build
$(HIHO_BUILD)/stage$(1)/Vtb_hiho: $(HIHO_RTL) $(HIHO_SRC)/tb_hiho.sv $(HIHO_SRC)/tb_hiho.cpp \
    $(MODEL_LIB) dv/model/cyb_code.h dv/model/cyb_consts.h
	@mkdir -p $$(@D)
	@$(HIHO_VERILATOR) -GSTAGE=$(1) -Mdir $$(@D) -o Vtb_hiho $(HIHO_RTL) $(HIHO_SRC)/tb_hiho.sv \
	  $(abspath $(HIHO_SRC)/tb_hiho.cpp) >$$(@D)/build.log 2>&1 \
	  || { tail -n 30 $$(@D)/build.log; rm -f $$@; exit 1; }
endef

$(eval $(call hiho_build,0))
$(eval $(call hiho_build,1))

# Parallel test runs share a build, so the build takes a lock.
hiho_make_sim = mkdir -p $(HIHO_BUILD) && flock $(HIHO_BUILD)/stage$(1).lock \
	$(MAKE) --no-print-directory $(HIHO_BUILD)/stage$(1)/Vtb_hiho

# A build error, a crash or a failed assertion also reads as a failure.
HIHO_ANCHOR_CASE := $(abspath dv/tests/cases/hiho_anchor_guard.txt)

hiho_run = cd $(HIHO_BUILD)/stage$(1) && ./Vtb_hiho --case $(2) --name $(3) --seed $(4) \
	--anchor-file $(HIHO_ANCHOR_CASE) \
	+verilator+rand+reset+2 +verilator+seed+$(4) >$(3).log 2>&1; \
	status=$$?; cat $(3).log; \
	if [[ $$status -ne 0 ]] && ! grep -qx "FAIL $(3)" $(3).log; then echo "FAIL $(3)"; fi; \
	exit $$status

$(addprefix hiho_,$(HIHO_CASES)): hiho_%:
	@$(call hiho_make_sim,0) || { echo "FAIL $@"; exit 1; }
	@$(call hiho_run,0,$*,$@,$(HIHO_SEED))

hiho_stage1:
	@$(call hiho_make_sim,1) || { echo "FAIL $@"; exit 1; }
	@$(call hiho_run,1,all,$@,$(HIHO_SEED_STAGE1))

# binaries that make test builds before it runs the tests in parallel
TEST_BUILDS += $(HIHO_BUILD)/stage0/Vtb_hiho $(HIHO_BUILD)/stage1/Vtb_hiho
