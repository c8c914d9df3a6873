# AXI bridge unit test

SHELL := /bin/bash

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD = $(ROOT)/build/axib$(COVERAGE_SUFFIX)
SIM_BUILD := $(ROOT)/build/sim/axib
VERILATOR ?= verilator
RUN_ARGS ?= +verilator+rand+reset+2

include $(ROOT)/tools/tools.mk
COVERAGE_UNIT := axib
include $(ROOT)/dv/cov/cov.mk
include $(ROOT)/dv/known.mk

# Compile the model at -O1 and its set-up code unoptimized, which halves the build for about the same run time
VFLAGS := --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique -Wno-fatal \
  --top-module qd_axib_tb -CFLAGS -std=c++17 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O2

SOURCES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/unit/axib/axib.f))
HARNESS := $(ROOT)/dv/unit/axib/tb_qd_axib.cpp
BINDS :=

# The burst table alone, with its checker
TAB_BUILD := $(ROOT)/build/axib_tab
TAB_FILES := rtl/pkg/qd_pkg.sv rtl/proto/qd_axib_pkg.sv rtl/proto/qd_axib_tab.sv dv/chk/qd_axib_tab_chk.sv \
  dv/chk/qd_axib_order_chk.sv
TAB_HARNESS := $(ROOT)/dv/unit/axib/tb_qd_axib_tab.cpp
TAB_VFLAGS := --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique -Wno-fatal \
  --top-module qd_axib_tab -CFLAGS -O2 -CFLAGS -std=c++17

.PHONY: all run build tab-build sim sim-build clean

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

build: $(BUILD)/Vqd_axib_tb $(TAB_BUILD)/Vqd_axib_tab

$(BUILD)/Vqd_axib_tb: $(SOURCES) $(HARNESS) $(BINDS)
	@mkdir -p $(BUILD)
	@echo "Building the AXI bridge testbench"
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) -f dv/unit/axib/axib.f $(BINDS) $(HARNESS) -Mdir $(BUILD) \
	  -o Vqd_axib_tb > $(BUILD)/build.log 2>&1 || (tail -n 40 $(BUILD)/build.log; exit 1)

$(TAB_BUILD)/Vqd_axib_tab: $(addprefix $(ROOT)/,$(TAB_FILES)) $(TAB_HARNESS)
	@mkdir -p $(TAB_BUILD)
	@echo "Building the burst table testbench"
	cd $(ROOT) && $(VERILATOR) $(TAB_VFLAGS) $(TAB_FILES) $(TAB_HARNESS) -Mdir $(TAB_BUILD) -o Vqd_axib_tab \
	  > $(TAB_BUILD)/build.log 2>&1 || (tail -n 40 $(TAB_BUILD)/build.log; exit 1)

tab-build: $(TAB_BUILD)/Vqd_axib_tab

# Run the burst table alone, then the bridge
run: build
	@status=0; \
	$(KNOWN_RUN) table $(TAB_BUILD)/Vqd_axib_tab $(RUN_ARGS) || status=1; \
	$(KNOWN_RUN) bridge $(BUILD)/Vqd_axib_tb $(RUN_ARGS) || status=1; \
	exit $$status

sim-build: $(SIM_BUILD)/Vqd_axib_tb

$(SIM_BUILD)/Vqd_axib_tb: $(SOURCES) $(HARNESS) $(BINDS)
	@mkdir -p $(SIM_BUILD)
	@echo "Building the AXI bridge testbench for the simulator"
	cd $(ROOT) && $(SIM_VERILATE) $(VFLAGS) -f dv/unit/axib/axib.f $(BINDS) $(HARNESS) -Mdir $(SIM_BUILD) \
	  -o Vqd_axib_tb > $(SIM_BUILD)/build.log 2>&1 || (tail -n 40 $(SIM_BUILD)/build.log; exit 1)

# The simulator's build runs slower, so it runs the first test only
sim: sim-build
	@$(KNOWN_RUN) simulator env AXIB_TEST=random_few_ids $(SIM_BUILD)/Vqd_axib_tb $(RUN_ARGS)

clean:
	rm -rf $(BUILD) $(TAB_BUILD) $(SIM_BUILD)
