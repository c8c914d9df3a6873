# CRC unit test

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD = $(ROOT)/build/prim/crc$(COVERAGE_SUFFIX)
SIM_BUILD := $(ROOT)/build/sim/crc
VERILATOR ?= verilator
RUN_ARGS ?= +verilator+rand+reset+2

include $(ROOT)/tools/tools.mk
COVERAGE_UNIT := crc
include $(ROOT)/dv/cov/cov.mk
include $(ROOT)/dv/known.mk

SOURCES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/unit/crc/crc.f))
HARNESS := $(ROOT)/dv/unit/crc/tb_qd_crc.cpp
VERILATE_FLAGS := --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
  -f dv/unit/crc/crc.f --top-module qd_crc $(HARNESS) -LDFLAGS -lz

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

build: $(BUILD)/Vqd_crc

$(BUILD)/Vqd_crc: $(SOURCES) $(HARNESS)
	@mkdir -p $(BUILD)
	@echo "Building the CRC testbench in $(BUILD)"
	cd $(ROOT) && $(VERILATOR) $(VERILATE_FLAGS) -Mdir $(BUILD) -o Vqd_crc > $(BUILD).log 2>&1 || \
	  (cat $(BUILD).log; exit 1)

run: build
	@$(KNOWN_RUN) verilator $(BUILD)/Vqd_crc $(RUN_ARGS)

# Build the same harness with the simulator
sim-build: $(SIM_BUILD)/Vqd_crc

$(SIM_BUILD)/Vqd_crc: $(SOURCES) $(HARNESS)
	@mkdir -p $(SIM_BUILD)
	@echo "Building the CRC testbench for the simulator in $(SIM_BUILD)"
	cd $(ROOT) && $(SIM_VERILATE) $(VERILATE_FLAGS) -Mdir $(SIM_BUILD) -o Vqd_crc > $(SIM_BUILD).log 2>&1 || \
	  (cat $(SIM_BUILD).log; exit 1)

sim: sim-build
	@$(KNOWN_RUN) simulator $(SIM_BUILD)/Vqd_crc $(RUN_ARGS)

clean:
	rm -rf $(BUILD) $(BUILD).log $(SIM_BUILD) $(SIM_BUILD).log

# Lint the generator and checker; the shared package's unused constants are not this unit's
.PHONY: lint
lint:
	cd $(ROOT) && $(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM -f dv/unit/crc/crc.f --top-module qd_crc
	cd $(ROOT) && slang -q -Weverything -f dv/unit/crc/crc.f --top qd_crc 2>&1 | \
	  { ! grep -E "^rtl/link/qd_crc.sv.*(warning|error)"; }
