# Reference model: library, self-checks and correction runs
#
# Standalone: make -f dv/model/model.mk [model-lib|model-test|correction]
# Paths are relative to the repository root.

ifeq ($(origin RUN_CHECK),undefined)
SHELL := bash
endif

MODEL_SRC   ?= dv/model
MODEL_PYDIR ?= dv/scripts
MODEL_BUILD ?= $(or $(BUILD_DIR),build)/model
MODEL_RTL   ?= $(or $(RTL_DIR),rtl)
MODEL_CXX   ?= g++
MODEL_CXXFLAGS ?= -std=c++17 -O2 -g -Wall -Wextra -fPIC
MODEL_JOBS  ?= 3
MODEL_VENV  ?= $(MODEL_BUILD)/venv

MODEL_LIB_SRCS := $(MODEL_SRC)/cyb_code.cpp $(MODEL_SRC)/cyb_model.cpp $(MODEL_SRC)/cyb_model_c.cpp
MODEL_HDRS := $(wildcard $(MODEL_SRC)/*.h)
MODEL_OBJS := $(patsubst $(MODEL_SRC)/%.cpp,$(MODEL_BUILD)/obj/%.o,$(MODEL_LIB_SRCS))
MODEL_LIB := $(MODEL_BUILD)/libcybmodel.a
MODEL_TOOLS := code_check code_test model_test consts_dump cyb_run

# Python with NumPy and galois: the caller's when it has them, else a venv here
MODEL_PYTHON_CMD = py=$(or $(PYTHON),python3); \
  if ! $$py -c 'import numpy, galois' 2>/dev/null; then \
    [[ -x $(MODEL_VENV)/bin/python ]] || python3 -m venv $(MODEL_VENV); \
    $(MODEL_VENV)/bin/python -c 'import numpy, galois' 2>/dev/null || \
      $(MODEL_VENV)/bin/pip install --quiet numpy==2.4.6 galois==0.4.12; \
    py=$(MODEL_VENV)/bin/python; \
  fi

# reports PASS or FAIL for target $(1) from the exit status of the commands $(2)
model_check = @set -o pipefail; if $(2); then echo "PASS $(1)"; else echo "FAIL $(1)"; exit 1; fi

.PHONY: model-lib model-tools model-test model-code model-tick model-consts model-galois
.PHONY: model-correction

TESTS += model-code model-tick model-consts model-galois
CORRECTION_RUNS += model-correction

model-lib: $(MODEL_LIB)

$(MODEL_BUILD)/obj/%.o: $(MODEL_SRC)/%.cpp $(MODEL_HDRS)
	@mkdir -p $(dir $@)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_SRC) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJS)
	@rm -f $@
	ar rcs $@ $^

$(MODEL_BUILD)/code_check: $(MODEL_SRC)/code_check_main.cpp $(MODEL_LIB)
$(MODEL_BUILD)/code_test: $(MODEL_SRC)/code_test.cpp $(MODEL_LIB)
$(MODEL_BUILD)/model_test: $(MODEL_SRC)/model_test.cpp $(MODEL_LIB)
$(MODEL_BUILD)/consts_dump: $(MODEL_SRC)/consts_dump_main.cpp $(MODEL_LIB)
$(MODEL_BUILD)/cyb_run: $(MODEL_SRC)/cyb_run_main.cpp $(MODEL_LIB)

$(addprefix $(MODEL_BUILD)/,$(MODEL_TOOLS)): $(MODEL_HDRS)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_SRC) $(filter %.cpp,$^) $(MODEL_LIB) -o $@

model-tools: $(addprefix $(MODEL_BUILD)/,$(MODEL_TOOLS))

model-test: model-code model-tick model-consts model-galois

model-code: $(MODEL_BUILD)/code_test
	$(call model_check,$@,$<)

model-tick: $(MODEL_BUILD)/model_test
	$(call model_check,$@,$<)

# package constants as the simulator elaborates them, against the model's copies
$(MODEL_BUILD)/consts_sv/Vcyb_consts_dump: $(MODEL_SRC)/cyb_consts_dump.sv \
    $(MODEL_RTL)/cyb_pkg.sv $(MODEL_RTL)/cyb_pattern_pkg.sv
	@mkdir -p $(dir $@)
	verilator --binary -j $(MODEL_JOBS) --top-module cyb_consts_dump -Mdir $(dir $@) \
	  $(MODEL_RTL)/cyb_pkg.sv $(MODEL_RTL)/cyb_pattern_pkg.sv $< >$(dir $@)build.log 2>&1 \
	  || { cat $(dir $@)build.log; rm -f $@; exit 1; }

model-consts: $(MODEL_BUILD)/consts_sv/Vcyb_consts_dump $(MODEL_BUILD)/consts_dump
	$(call model_check,$@,$(MODEL_BUILD)/consts_sv/Vcyb_consts_dump | grep '=' \
	  >$(MODEL_BUILD)/consts_rtl.txt && $(MODEL_BUILD)/consts_dump >$(MODEL_BUILD)/consts_model.txt \
	  && diff $(MODEL_BUILD)/consts_rtl.txt $(MODEL_BUILD)/consts_model.txt)

model-galois: $(MODEL_BUILD)/code_check
	$(call model_check,$@,{ $(MODEL_PYTHON_CMD); \
	  $$py $(MODEL_PYDIR)/check_bch_galois.py --driver $(MODEL_BUILD)/code_check; })

# Correction measurements, outside CI. CORRECTION_ONLY names groups to run
# alone, and such a run fails, because the judged targets it leaves out are
# counted as missed.
CORRECTION_ONLY ?=
MODEL_RUN_CHECK := $(or $(RUN_CHECK),dv/scripts/run_check.sh)
MODEL_CORRECTION_TIMEOUT ?= 3600

model-correction: $(MODEL_BUILD)/cyb_run
	@$(MODEL_PYTHON_CMD); status=0; \
	  $(MODEL_RUN_CHECK) --timeout $(MODEL_CORRECTION_TIMEOUT) correction $@ -- \
	  $$py $(MODEL_PYDIR)/run_correction.py --runner $(MODEL_BUILD)/cyb_run \
	  --gen $(MODEL_PYDIR)/gen_llr.py --jobs $(MODEL_JOBS) --out $(MODEL_BUILD)/correction \
	  --report $(MODEL_BUILD)/correction_report.txt $(if $(CORRECTION_ONLY),--only $(CORRECTION_ONLY)) \
	  || status=1; echo "report: $(MODEL_BUILD)/correction_report.txt"; exit $$status

# alpha and beta sweeps on the tuning seeds
.PHONY: correction-tuning
correction-tuning: $(MODEL_BUILD)/cyb_run
	@$(MODEL_PYTHON_CMD); $$py $(MODEL_PYDIR)/run_correction.py --tuning \
	  --runner $(MODEL_BUILD)/cyb_run --gen $(MODEL_PYDIR)/gen_llr.py --jobs $(MODEL_JOBS) \
	  --out $(MODEL_BUILD)/tuning --report $(MODEL_BUILD)/tuning_report.txt \
	  $(if $(CORRECTION_ONLY),--only $(CORRECTION_ONLY))

# standalone use, without the top Makefile
ifeq ($(origin RUN_CHECK),undefined)
.DEFAULT_GOAL := model-lib
.PHONY: correction
correction: model-correction
endif

# binaries that make test builds before it runs the tests in parallel
TEST_BUILDS += $(MODEL_LIB) $(addprefix $(MODEL_BUILD)/,code_check code_test model_test consts_dump)
