# Tag cache unit test

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
UNIT := $(ROOT)/dv/unit/tagc
BUILD = $(ROOT)/build/tagc/unit$(COVERAGE_SUFFIX)
SIM_BUILD := $(ROOT)/build/sim/tagc
VERILATOR ?= verilator
CXX ?= g++
SEED ?= 1
RUN_ARGS ?= +verilator+rand+reset+2 +seed=$(SEED)

SOURCES := $(addprefix $(ROOT)/,$(shell cat $(UNIT)/tagc.f))
HARNESS := $(UNIT)/tb_qd_tagc.cpp
HEADERS := $(UNIT)/tagc_model.h
VERILATE_FLAGS := --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique -Wno-fatal \
  -f $(UNIT)/tagc.f --top-module qd_tagc_tb $(HARNESS) -CFLAGS -O1 -CFLAGS -I$(UNIT)

include $(ROOT)/tools/tools.mk
COVERAGE_UNIT := tagc
include $(ROOT)/dv/cov/cov.mk
include $(ROOT)/dv/known.mk

.PHONY: all model test run build sim sim-build clean

# Check the reference model, then run the testbench in Verilator and in the simulator
all:
	@passed=0; failed=0; \
	for pass in model:model test:Verilator sim:simulator; do \
	  if $(MAKE) --no-print-directory $${pass%%:*}; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); echo "== $${pass#*:} FAILED"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

model: $(BUILD)/model_test
	@$(KNOWN_RUN) model $(BUILD)/model_test

$(BUILD)/model_test: $(UNIT)/test_tagc_model.cpp $(HEADERS)
	@mkdir -p $(BUILD)
	$(CXX) -std=c++17 -O1 -Wall -Wextra -o $@ $<

build: $(BUILD)/Vqd_tagc_tb

$(BUILD)/Vqd_tagc_tb: $(SOURCES) $(HARNESS) $(HEADERS) $(UNIT)/tagc.f
	@mkdir -p $(BUILD)
	@echo "Building the tag cache testbench in $(BUILD)"
	cd $(ROOT) && $(VERILATOR) $(VERILATE_FLAGS) -Mdir $(BUILD) -o Vqd_tagc_tb > $(BUILD).log 2>&1 || \
	  (cat $(BUILD).log; exit 1)

test run: build
	@$(KNOWN_RUN) verilator $(BUILD)/Vqd_tagc_tb $(RUN_ARGS)

# Build the same harness with the simulator
sim-build: $(SIM_BUILD)/Vqd_tagc_tb

$(SIM_BUILD)/Vqd_tagc_tb: $(SOURCES) $(HARNESS) $(HEADERS) $(UNIT)/tagc.f
	@mkdir -p $(SIM_BUILD)
	@echo "Building the tag cache testbench for the simulator in $(SIM_BUILD)"
	cd $(ROOT) && $(SIM_VERILATE) $(VERILATE_FLAGS) -Mdir $(SIM_BUILD) -o Vqd_tagc_tb > $(SIM_BUILD).log 2>&1 || \
	  (cat $(SIM_BUILD).log; exit 1)

sim: sim-build
	@$(KNOWN_RUN) simulator $(SIM_BUILD)/Vqd_tagc_tb $(RUN_ARGS)

clean:
	rm -rf $(BUILD) $(BUILD).log $(SIM_BUILD) $(SIM_BUILD).log
