# Unit test of the ingress, descriptor ring and egress, three seeds

FRONT_DIR := $(BUILD_DIR)/front/unit
FRONT_SIM := $(FRONT_DIR)/obj/Vtb_front
FRONT_SOURCES := $(RTL_DIR)/cyb_pkg.sv $(RTL_DIR)/cyb_clock_gate.sv $(RTL_DIR)/cyb_reset_sync.sv \
	$(RTL_DIR)/cyb_ingress.sv $(RTL_DIR)/cyb_sched.sv $(RTL_DIR)/cyb_desc_ring.sv \
	$(RTL_DIR)/cyb_egress.sv dv/unit/front/tb_front.sv
FRONT_SEEDS := 1 2 3

$(FRONT_SIM): $(FRONT_SOURCES)
	@mkdir -p $(FRONT_DIR)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_front +incdir+$(RTL_DIR) -Mdir $(FRONT_DIR)/obj \
	  -CFLAGS -O2 $(FRONT_SOURCES) >$(FRONT_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(FRONT_DIR)/build.log; exit 1; }

define front_test
front_unit_s$(1): $(FRONT_SIM)
	@$(FRONT_SIM) +seed=$(1) >$(FRONT_DIR)/s$(1).log 2>&1; status=$$$$?; \
	  sed 's/front_unit/front_unit_s$(1)/' $(FRONT_DIR)/s$(1).log | tail -n 40; \
	  if [[ $$$$status -ne 0 ]] || ! grep -q '^PASS front_unit' $(FRONT_DIR)/s$(1).log; then \
	    echo "FAIL front_unit_s$(1)"; exit 1; \
	  fi
endef
$(foreach seed,$(FRONT_SEEDS),$(eval $(call front_test,$(seed))))

TESTS += $(addprefix front_unit_s,$(FRONT_SEEDS))

# binaries that make test builds before it runs the tests in parallel
TEST_BUILDS += $(FRONT_SIM)
