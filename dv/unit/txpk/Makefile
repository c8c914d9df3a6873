# Packer unit test

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD = $(ROOT)/build/txpk/unit$(COVERAGE_SUFFIX)
SIM_BUILD := $(ROOT)/build/sim/txpk
VERILATOR ?= verilator
RUN_ARGS ?= +verilator+rand+reset+2

include $(ROOT)/tools/tools.mk
COVERAGE_UNIT := txpk
include $(ROOT)/dv/cov/cov.mk
include $(ROOT)/dv/known.mk

SOURCES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/unit/txpk/txpk.f))
HARNESS := $(ROOT)/dv/unit/txpk/tb_qd_txpk.cpp
HEADERS := $(ROOT)/dv/unit/txpk/txpk_flit.h
VERILATE_FLAGS := --cc --exe --build -j 2 --assert -Wno-fatal --x-assign unique --x-initial unique \
  -f dv/unit/txpk/txpk.f --top-module qd_txpk $(HARNESS) -CFLAGS -O1 -CFLAGS -I$(ROOT)/dv/unit/txpk

.PHONY: all run build sim sim-build clean

# Run the testbench in Verilator, then in the simulator
all:
	@passed=0; failed=0; \
	for pass in run:Verilator sim:simulator; do \
	  if $(MAKE) --no-print-directory $${pass%%:*}; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); echo "== $${pass#*:} FAILED"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

build: $(BUILD)/Vqd_txpk

$(BUILD)/Vqd_txpk: $(SOURCES) $(HARNESS) $(HEADERS)
	@mkdir -p $(BUILD)
	@echo "Building the packer testbench in $(BUILD)"
	cd $(ROOT) && $(VERILATOR) $(VERILATE_FLAGS) -Mdir $(BUILD) -o Vqd_txpk > $(BUILD).log 2>&1 || \
	  (cat $(BUILD).log; exit 1)

run: build
	@$(KNOWN_RUN) verilator $(BUILD)/Vqd_txpk $(RUN_ARGS)

# Build the same harness with the simulator
sim-build: $(SIM_BUILD)/Vqd_txpk

$(SIM_BUILD)/Vqd_txpk: $(SOURCES) $(HARNESS) $(HEADERS)
	@mkdir -p $(SIM_BUILD)
	@echo "Building the packer testbench for the simulator in $(SIM_BUILD)"
	cd $(ROOT) && $(SIM_VERILATE) $(VERILATE_FLAGS) -Mdir $(SIM_BUILD) -o Vqd_txpk > $(SIM_BUILD).log 2>&1 || \
	  (cat $(SIM_BUILD).log; exit 1)

sim: sim-build
	@$(KNOWN_RUN) simulator $(SIM_BUILD)/Vqd_txpk $(RUN_ARGS)

clean:
	rm -rf $(BUILD) $(BUILD).log $(SIM_BUILD) $(SIM_BUILD).log
