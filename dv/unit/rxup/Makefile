# Unpacker unit test

SHELL := /bin/bash

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD = $(ROOT)/build/rxup$(COVERAGE_SUFFIX)
SIM_BUILD := $(ROOT)/build/sim/rxup
VERILATOR ?= verilator
RUN_ARGS ?= +verilator+rand+reset+2

include $(ROOT)/tools/tools.mk
COVERAGE_UNIT := rxup
include $(ROOT)/dv/cov/cov.mk
include $(ROOT)/dv/known.mk

VFLAGS := --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
  -Wno-SYNCASYNCNET -CFLAGS -O1 -CFLAGS -I$(ROOT)/dv/unit/rxup

SOURCES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/unit/rxup/rxup.f))
HARNESS := $(ROOT)/dv/unit/rxup/tb_qd_rxup.cpp
HEADERS := $(ROOT)/dv/unit/rxup/rxup_flit.h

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

build: $(BUILD)/coh/Vrxup $(BUILD)/axi/Vrxup_axi

# The coherent build is the one the top level uses. The second enables the AXI and stream kinds.
COH_FLAGS := $(VFLAGS) -f dv/unit/rxup/rxup.f --top-module qd_rxup --prefix Vrxup $(HARNESS)
AXI_FLAGS := $(VFLAGS) -f dv/unit/rxup/rxup.f --top-module qd_rxup -GAXI_STR_EN=1\'b1 -CFLAGS -DQD_RXUP_AXI \
  --prefix Vrxup_axi $(HARNESS)

$(BUILD)/coh/Vrxup: $(SOURCES) $(HARNESS) $(HEADERS)
	@mkdir -p $(BUILD)/coh
	@echo "Building the unpacker testbench (coherent kinds)"
	cd $(ROOT) && $(VERILATOR) $(COH_FLAGS) -Mdir $(BUILD)/coh -o Vrxup > $(BUILD)/coh.log 2>&1 \
	  || (cat $(BUILD)/coh.log; exit 1)

$(BUILD)/axi/Vrxup_axi: $(SOURCES) $(HARNESS) $(HEADERS)
	@mkdir -p $(BUILD)/axi
	@echo "Building the unpacker testbench (AXI and stream kinds)"
	cd $(ROOT) && $(VERILATOR) $(AXI_FLAGS) -Mdir $(BUILD)/axi -o Vrxup_axi > $(BUILD)/axi.log 2>&1 \
	  || (cat $(BUILD)/axi.log; exit 1)

# Run both builds in folder $(1) as tests named with prefix $(2), then add up their results into one line
define run_both
	@set -o pipefail; \
	$(KNOWN_RUN) $(2)coherent $(1)/coh/Vrxup $(RUN_ARGS) | tee $(1)/coh.out; coh=$$?; \
	$(KNOWN_RUN) $(2)every_kind $(1)/axi/Vrxup_axi $(RUN_ARGS) | tee $(1)/axi.out; axi=$$?; \
	{ grep 'passed,' $(1)/coh.out | tail -n 1; grep 'passed,' $(1)/axi.out | tail -n 1; } | \
	  awk '/passed,/ { p += $$1; f += $$3; n++ } END { if (n != 2) f += 2 - n; printf "%d passed, %d failed\n", p, f }'; \
	test $$coh -eq 0 && test $$axi -eq 0
endef

run: build
	$(call run_both,$(BUILD),)

# Build both harnesses with the simulator
sim-build: $(SIM_BUILD)/coh/Vrxup $(SIM_BUILD)/axi/Vrxup_axi

$(SIM_BUILD)/coh/Vrxup: $(SOURCES) $(HARNESS) $(HEADERS)
	@mkdir -p $(SIM_BUILD)/coh
	@echo "Building the unpacker testbench for the simulator (coherent kinds)"
	cd $(ROOT) && $(SIM_VERILATE) $(COH_FLAGS) -Mdir $(SIM_BUILD)/coh -o Vrxup > $(SIM_BUILD)/coh.log 2>&1 \
	  || (cat $(SIM_BUILD)/coh.log; exit 1)

$(SIM_BUILD)/axi/Vrxup_axi: $(SOURCES) $(HARNESS) $(HEADERS)
	@mkdir -p $(SIM_BUILD)/axi
	@echo "Building the unpacker testbench for the simulator (AXI and stream kinds)"
	cd $(ROOT) && $(SIM_VERILATE) $(AXI_FLAGS) -Mdir $(SIM_BUILD)/axi -o Vrxup_axi > $(SIM_BUILD)/axi.log 2>&1 \
	  || (cat $(SIM_BUILD)/axi.log; exit 1)

sim: sim-build
	$(call run_both,$(SIM_BUILD),simulator_)

clean:
	rm -rf $(BUILD)/coh $(BUILD)/axi $(BUILD)/coh.log $(BUILD)/axi.log $(BUILD)/coh.out $(BUILD)/axi.out $(SIM_BUILD)
