# Stream unit test

SHELL := /bin/bash

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD = $(ROOT)/build/strm$(COVERAGE_SUFFIX)
SIM_BUILD := $(ROOT)/build/sim/strm
VERILATOR ?= verilator
RUN_ARGS ?= +verilator+rand+reset+2

include $(ROOT)/tools/tools.mk
COVERAGE_UNIT := strm
include $(ROOT)/dv/cov/cov.mk
include $(ROOT)/dv/known.mk

# Compile the model at -O1 and its set-up code unoptimized, which halves the build for about the same run time
VFLAGS := --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique -Wno-fatal \
  --top-module qd_strm_tb -CFLAGS -std=c++17 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O2

SOURCES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/unit/strm/strm.f))
HARNESS := $(ROOT)/dv/unit/strm/tb_qd_strm.cpp
BINDS :=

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

build: $(BUILD)/Vqd_strm_tb

$(BUILD)/Vqd_strm_tb: $(SOURCES) $(HARNESS) $(BINDS)
	@mkdir -p $(BUILD)
	@echo "Building the stream testbench"
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) -f dv/unit/strm/strm.f $(BINDS) $(HARNESS) -Mdir $(BUILD) \
	  -o Vqd_strm_tb > $(BUILD)/build.log 2>&1 || (tail -n 40 $(BUILD)/build.log; exit 1)

run: build
	@$(KNOWN_RUN) verilator $(BUILD)/Vqd_strm_tb $(RUN_ARGS)

sim-build: $(SIM_BUILD)/Vqd_strm_tb

$(SIM_BUILD)/Vqd_strm_tb: $(SOURCES) $(HARNESS) $(BINDS)
	@mkdir -p $(SIM_BUILD)
	@echo "Building the stream testbench for the simulator"
	cd $(ROOT) && $(SIM_VERILATE) $(VFLAGS) -f dv/unit/strm/strm.f $(BINDS) $(HARNESS) -Mdir $(SIM_BUILD) \
	  -o Vqd_strm_tb > $(SIM_BUILD)/build.log 2>&1 || (tail -n 40 $(SIM_BUILD)/build.log; exit 1)

# The simulator's build runs slower, so it runs the first test only
sim: sim-build
	@$(KNOWN_RUN) simulator env STRM_TEST=packets $(SIM_BUILD)/Vqd_strm_tb $(RUN_ARGS)

clean:
	rm -rf $(BUILD) $(SIM_BUILD)
