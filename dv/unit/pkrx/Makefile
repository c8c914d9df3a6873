# Packer and unpacker pair test

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD = $(ROOT)/build/txpk/pkrx$(COVERAGE_SUFFIX)
SIM_BUILD := $(ROOT)/build/sim/pkrx
VERILATOR ?= verilator
RUN_ARGS ?= +verilator+rand+reset+2

include $(ROOT)/tools/tools.mk
COVERAGE_UNIT := pkrx
include $(ROOT)/dv/cov/cov.mk
include $(ROOT)/dv/known.mk

VFLAGS := --cc --exe --build -j 2 --assert -Wno-fatal --x-assign unique --x-initial unique \
  -CFLAGS -O1 -CFLAGS -I$(ROOT)/dv/unit/txpk

SOURCES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/unit/pkrx/pkrx.f))
HARNESS := $(ROOT)/dv/unit/pkrx/tb_qd_pkrx.cpp
HEADERS := $(ROOT)/dv/unit/txpk/txpk_flit.h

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

build: $(BUILD)/coh/Vpkrx $(BUILD)/axi/Vpkrx_axi

# The coherent build is the shipped configuration; the second adds the AXI and stream kinds
COH_FLAGS := $(VFLAGS) -f dv/unit/pkrx/pkrx.f --top-module qd_pkrx_tb -GAXI_STR_EN=1\'b0 --prefix Vpkrx $(HARNESS)
AXI_FLAGS := $(VFLAGS) -f dv/unit/pkrx/pkrx.f --top-module qd_pkrx_tb -GAXI_STR_EN=1\'b1 -CFLAGS -DQD_PKRX_AXI \
  --prefix Vpkrx_axi $(HARNESS)

$(BUILD)/coh/Vpkrx: $(SOURCES) $(HARNESS) $(HEADERS)
	@mkdir -p $(BUILD)/coh
	@echo "Building the pair testbench (coherent kinds)"
	cd $(ROOT) && $(VERILATOR) $(COH_FLAGS) -Mdir $(BUILD)/coh -o Vpkrx > $(BUILD)/coh.log 2>&1 \
	  || (cat $(BUILD)/coh.log; exit 1)

$(BUILD)/axi/Vpkrx_axi: $(SOURCES) $(HARNESS) $(HEADERS)
	@mkdir -p $(BUILD)/axi
	@echo "Building the pair testbench (every kind)"
	cd $(ROOT) && $(VERILATOR) $(AXI_FLAGS) -Mdir $(BUILD)/axi -o Vpkrx_axi > $(BUILD)/axi.log 2>&1 \
	  || (cat $(BUILD)/axi.log; exit 1)

run: build
	@status=0; \
	$(KNOWN_RUN) coherent $(BUILD)/coh/Vpkrx $(RUN_ARGS) || status=1; \
	$(KNOWN_RUN) every_kind $(BUILD)/axi/Vpkrx_axi $(RUN_ARGS) || status=1; \
	exit $$status

# Build both harnesses with the simulator
sim-build: $(SIM_BUILD)/coh/Vpkrx $(SIM_BUILD)/axi/Vpkrx_axi

$(SIM_BUILD)/coh/Vpkrx: $(SOURCES) $(HARNESS) $(HEADERS)
	@mkdir -p $(SIM_BUILD)/coh
	@echo "Building the pair testbench for the simulator (coherent kinds)"
	cd $(ROOT) && $(SIM_VERILATE) $(COH_FLAGS) -Mdir $(SIM_BUILD)/coh -o Vpkrx > $(SIM_BUILD)/coh.log 2>&1 \
	  || (cat $(SIM_BUILD)/coh.log; exit 1)

$(SIM_BUILD)/axi/Vpkrx_axi: $(SOURCES) $(HARNESS) $(HEADERS)
	@mkdir -p $(SIM_BUILD)/axi
	@echo "Building the pair testbench for the simulator (every kind)"
	cd $(ROOT) && $(SIM_VERILATE) $(AXI_FLAGS) -Mdir $(SIM_BUILD)/axi -o Vpkrx_axi > $(SIM_BUILD)/axi.log 2>&1 \
	  || (cat $(SIM_BUILD)/axi.log; exit 1)

sim: sim-build
	@status=0; \
	$(KNOWN_RUN) simulator_coherent $(SIM_BUILD)/coh/Vpkrx $(RUN_ARGS) || status=1; \
	$(KNOWN_RUN) simulator_every_kind $(SIM_BUILD)/axi/Vpkrx_axi $(RUN_ARGS) || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD) $(BUILD)/coh.log $(BUILD)/axi.log $(SIM_BUILD)
