# Replay unit test

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
UNIT := $(ROOT)/dv/unit/rply
BUILD = $(ROOT)/build/rply/unit$(COVERAGE_SUFFIX)
VERILATOR ?= verilator
SEED ?= 1
RUN_ARGS ?= +verilator+rand+reset+2 +seed=$(SEED)

SOURCES := $(addprefix $(ROOT)/,$(shell cat $(UNIT)/rply.f))
HARNESS := $(UNIT)/tb_qd_rply.cpp
SIM_BUILD := $(ROOT)/build/sim/rply
VERILATE_FLAGS := --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique -Wno-fatal \
  -f $(UNIT)/rply.f --top-module qd_rply_tb $(HARNESS) -CFLAGS -O1

include $(ROOT)/tools/tools.mk
COVERAGE_UNIT := rply
include $(ROOT)/dv/cov/cov.mk
include $(ROOT)/dv/known.mk

.PHONY: all test run build sim sim-build lint clean

# Run the testbench in Verilator, then in the simulator
all:
	@passed=0; failed=0; \
	for pass in test:Verilator sim:simulator; do \
	  if $(MAKE) --no-print-directory $${pass%%:*}; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); echo "== $${pass#*:} FAILED"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

build: $(BUILD)/Vqd_rply_tb

$(BUILD)/Vqd_rply_tb: $(SOURCES) $(HARNESS) $(UNIT)/rply.f
	@mkdir -p $(BUILD)
	@echo "Building the replay testbench in $(BUILD)"
	cd $(ROOT) && $(VERILATOR) $(VERILATE_FLAGS) -Mdir $(BUILD) -o Vqd_rply_tb > $(BUILD).log 2>&1 || (cat $(BUILD).log; exit 1)

test run: build
	@$(KNOWN_RUN) verilator $(BUILD)/Vqd_rply_tb $(RUN_ARGS)

# Build the same harness with the simulator
sim-build: $(SIM_BUILD)/Vqd_rply_tb

$(SIM_BUILD)/Vqd_rply_tb: $(SOURCES) $(HARNESS) $(UNIT)/rply.f
	@mkdir -p $(SIM_BUILD)
	@echo "Building the replay testbench for the simulator in $(SIM_BUILD)"
	cd $(ROOT) && $(SIM_VERILATE) $(VERILATE_FLAGS) -Mdir $(SIM_BUILD) -o Vqd_rply_tb > $(SIM_BUILD).log 2>&1 || \
	  (cat $(SIM_BUILD).log; exit 1)

sim: sim-build
	@$(KNOWN_RUN) simulator $(SIM_BUILD)/Vqd_rply_tb $(RUN_ARGS)

lint:
	cd $(ROOT) && $(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM \
	  rtl/pkg/qd_pkg.sv rtl/prim/qd_secded_pkg.sv rtl/prim/qd_secded_enc.sv rtl/prim/qd_secded_dec.sv \
	  rtl/models/fakeram7_*.sv rtl/prim/qd_ram_pkg.sv rtl/prim/qd_ram_1p.sv rtl/prim/qd_ram_1p_copy.sv \
	  rtl/link/qd_rply_rb.sv rtl/link/qd_rply_rx.sv rtl/link/qd_rply.sv --top-module qd_rply

clean:
	rm -rf $(BUILD) $(BUILD).log
