# Coherent port unit test

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD = $(ROOT)/build/cport$(COVERAGE_SUFFIX)
VERILATOR ?= verilator
SEEDS ?= 1 2 3 4
CYCLES ?= 40000
RUN_ARGS ?= +verilator+rand+reset+2

SOURCES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/unit/cport/cport.f))
HARNESS := $(ROOT)/dv/unit/cport/tb_qd_cport.cpp
BIN = $(BUILD)/obj/Vqd_cport_tb
SIM_BUILD := $(ROOT)/build/sim/cport
SIM_BIN := $(SIM_BUILD)/Vqd_cport_tb
VERILATE_FLAGS := --cc --exe --build -j 2 --assert -Wno-fatal --x-assign unique --x-initial unique -CFLAGS -O1 \
  -f dv/unit/cport/cport.f --top-module qd_cport_tb $(HARNESS)

include $(ROOT)/tools/tools.mk
COVERAGE_UNIT := cport
include $(ROOT)/dv/cov/cov.mk
include $(ROOT)/dv/known.mk

# The harness writes its own counts, to the file that +coverage_file= names
cport_counts = $(if $(filter 1,$(COVERAGE)),+coverage_file=$(QD_COVERAGE_DIR)/$(1).dat)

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

build: $(BIN)

$(BIN): $(SOURCES) $(HARNESS)
	@mkdir -p $(BUILD)
	@echo "Building the coherent port testbench in $(BUILD)"
	cd $(ROOT) && $(VERILATOR) $(VERILATE_FLAGS) \
	  -Mdir $(BUILD)/obj -o Vqd_cport_tb > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

# Every seed runs in turn; the overflow run expects the overflow pulses it provokes
run: build
	@passed=0; failed=0; \
	for seed in $(SEEDS); do \
	  if $(KNOWN_RUN) seed$$seed $(BIN) $(RUN_ARGS) +seed=$$seed +cycles=$(CYCLES) $(call cport_counts,seed$$seed); then \
	    passed=$$((passed+1)); \
	  else failed=$$((failed+1)); fi; \
	done; \
	if $(KNOWN_RUN) overflow $(BIN) $(RUN_ARGS) +seed=9 +overflow +qd_cport_overflow_ok +qd_rqueue_overflow_ok $(call cport_counts,overflow); then \
	  passed=$$((passed+1)); else failed=$$((failed+1)); fi; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# The simulator runs one seed and the overflow run; Verilator runs every seed
sim-build: $(SIM_BIN)

$(SIM_BIN): $(SOURCES) $(HARNESS)
	@mkdir -p $(SIM_BUILD)
	@echo "Building the coherent port testbench for the simulator in $(SIM_BUILD)"
	cd $(ROOT) && $(SIM_VERILATE) $(VERILATE_FLAGS) -Mdir $(SIM_BUILD) -o Vqd_cport_tb > $(SIM_BUILD).log 2>&1 || \
	  (cat $(SIM_BUILD).log; exit 1)

sim: sim-build
	@status=0; \
	$(KNOWN_RUN) simulator_seed1 $(SIM_BIN) $(RUN_ARGS) +seed=1 +cycles=$(CYCLES) || status=1; \
	$(KNOWN_RUN) simulator_overflow $(SIM_BIN) $(RUN_ARGS) +seed=9 +overflow +qd_cport_overflow_ok \
	  +qd_rqueue_overflow_ok || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)/obj $(BUILD)/build.log $(SIM_BUILD) $(SIM_BUILD).log
