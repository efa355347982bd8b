# Carrier recovery model: library, self-test and the target measurements

ifeq ($(origin RUN_CHECK),undefined)
SHELL := bash
.DEFAULT_GOAL := cpr_model_test
endif

CPR_MODEL_SRC := dv/cpr/model
CPR_MODEL_SCRIPTS := dv/cpr/scripts
CPR_MODEL_BUILD := $(or $(BUILD_DIR),build)/cpr/model
CPR_MODEL_CXX ?= g++
CPR_MODEL_CXXFLAGS ?= -std=c++17 -O2 -g -Wall -Wextra -fPIC
CPR_MODEL_HDRS := $(wildcard $(CPR_MODEL_SRC)/*.h)
CPR_MODEL_LIB := $(CPR_MODEL_BUILD)/libcprmodel.a
CPR_MODEL_PYTHON ?= $(or $(PYTHON),python3)

CPR_MEASURE_DIR := $(or $(BUILD_DIR),build)/cpr/measure
CPR_MEASURE_JOBS ?= 3
CPR_MEASURE_RUNS := cpr_measure_tracking cpr_measure_slips cpr_measure_jumps

.PHONY: cpr-model-lib cpr_model_test cpr-measure $(CPR_MEASURE_RUNS)

TESTS += cpr_model_test
TEST_BUILDS += $(CPR_MODEL_LIB) $(CPR_MODEL_BUILD)/model_test

cpr-model-lib: $(CPR_MODEL_LIB)

$(CPR_MODEL_BUILD)/cpr_model.o: $(CPR_MODEL_SRC)/cpr_model.cpp $(CPR_MODEL_HDRS)
	@mkdir -p $(dir $@)
	$(CPR_MODEL_CXX) $(CPR_MODEL_CXXFLAGS) -I$(CPR_MODEL_SRC) -c $< -o $@

$(CPR_MODEL_LIB): $(CPR_MODEL_BUILD)/cpr_model.o
	@rm -f $@
	ar rcs $@ $^

$(CPR_MODEL_BUILD)/model_test: $(CPR_MODEL_SRC)/model_test.cpp $(CPR_MODEL_LIB)
$(CPR_MODEL_BUILD)/cpr_measure: $(CPR_MODEL_SRC)/cpr_measure_main.cpp $(CPR_MODEL_LIB)

$(CPR_MODEL_BUILD)/model_test $(CPR_MODEL_BUILD)/cpr_measure: $(CPR_MODEL_HDRS)
	$(CPR_MODEL_CXX) $(CPR_MODEL_CXXFLAGS) -I$(CPR_MODEL_SRC) $(filter %.cpp,$^) $(CPR_MODEL_LIB) -o $@

cpr_model_test: $(CPR_MODEL_BUILD)/model_test
	@if $<; then echo "PASS $@"; else echo "FAIL $@"; exit 1; fi

# Target measurements, outside CI. The runs go one after another, and each
# runs at most CPR_MEASURE_JOBS channel and model processes at once.
$(CPR_MEASURE_RUNS): cpr_measure_%: $(CPR_MODEL_BUILD)/cpr_measure
	@nice -n 5 $(CPR_MODEL_PYTHON) $(CPR_MODEL_SRC)/cpr_measure.py $* \
	  --runner $(CPR_MODEL_BUILD)/cpr_measure --channel $(CPR_MODEL_SCRIPTS)/cpr_channel.py \
	  --out $(CPR_MEASURE_DIR)/channels --report $(CPR_MEASURE_DIR)/$*.txt --jobs $(CPR_MEASURE_JOBS)

cpr-measure: $(CPR_MODEL_BUILD)/cpr_measure
	@mkdir -p $(CPR_MEASURE_DIR); status=0; for run in $(CPR_MEASURE_RUNS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $$run || status=1; done; \
	  cat $(addprefix $(CPR_MEASURE_DIR)/,$(patsubst cpr_measure_%,%.txt,$(CPR_MEASURE_RUNS))) \
	    >$(CPR_MEASURE_DIR)/report.txt 2>/dev/null; \
	  echo "report: $(CPR_MEASURE_DIR)/report.txt"; exit $$status
