# Unpacker unit test

SHELL := /bin/bash

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD := $(ROOT)/build/rxup
VERILATOR ?= verilator
RUN_ARGS ?= +verilator+rand+reset+2
VFLAGS := --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
  -Wno-SYNCASYNCNET -CFLAGS -O1 -CFLAGS -I$(ROOT)/dv/unit/rxup

SOURCES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/unit/rxup/rxup.f))
HARNESS := $(ROOT)/dv/unit/rxup/tb_qd_rxup.cpp
HEADERS := $(ROOT)/dv/unit/rxup/rxup_flit.h

.PHONY: all run build clean

all: run

build: $(BUILD)/coh/Vrxup $(BUILD)/axi/Vrxup_axi

# The coherent build is the one the top level uses. The second enables the AXI and stream kinds.
$(BUILD)/coh/Vrxup: $(SOURCES) $(HARNESS) $(HEADERS)
	@mkdir -p $(BUILD)/coh
	@echo "Building the unpacker testbench (coherent kinds)"
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) -f dv/unit/rxup/rxup.f --top-module qd_rxup \
	  --prefix Vrxup $(HARNESS) -Mdir $(BUILD)/coh -o Vrxup > $(BUILD)/coh.log 2>&1 \
	  || (cat $(BUILD)/coh.log; exit 1)

$(BUILD)/axi/Vrxup_axi: $(SOURCES) $(HARNESS) $(HEADERS)
	@mkdir -p $(BUILD)/axi
	@echo "Building the unpacker testbench (AXI and stream kinds)"
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) -f dv/unit/rxup/rxup.f --top-module qd_rxup \
	  -GAXI_STR_EN=1\'b1 -CFLAGS -DQD_RXUP_AXI --prefix Vrxup_axi $(HARNESS) \
	  -Mdir $(BUILD)/axi -o Vrxup_axi > $(BUILD)/axi.log 2>&1 \
	  || (cat $(BUILD)/axi.log; exit 1)

# Run both builds, then add up their results into one line
run: build
	@set -o pipefail; \
	$(BUILD)/coh/Vrxup $(RUN_ARGS) | tee $(BUILD)/coh.out; coh=$$?; \
	$(BUILD)/axi/Vrxup_axi $(RUN_ARGS) | tee $(BUILD)/axi.out; axi=$$?; \
	tail -q -n 1 $(BUILD)/coh.out $(BUILD)/axi.out | \
	  awk '/passed,/ { p += $$1; f += $$3; n++ } END { if (n != 2) f += 2 - n; printf "%d passed, %d failed\n", p, f }'; \
	test $$coh -eq 0 && test $$axi -eq 0

clean:
	rm -rf $(BUILD)/coh $(BUILD)/axi $(BUILD)/coh.log $(BUILD)/axi.log $(BUILD)/coh.out $(BUILD)/axi.out
