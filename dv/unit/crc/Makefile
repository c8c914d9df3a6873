# CRC unit test

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD := $(ROOT)/build/prim/crc
VERILATOR ?= verilator
RUN_ARGS ?= +verilator+rand+reset+2

SOURCES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/unit/crc/crc.f))
HARNESS := $(ROOT)/dv/unit/crc/tb_qd_crc.cpp

.PHONY: all run build clean

all: run

build: $(BUILD)/Vqd_crc

$(BUILD)/Vqd_crc: $(SOURCES) $(HARNESS)
	@echo "Building the CRC testbench in $(BUILD)"
	cd $(ROOT) && $(VERILATOR) --cc --exe --build -j 2 --assert \
	  --x-assign unique --x-initial unique \
	  -f dv/unit/crc/crc.f --top-module qd_crc $(HARNESS) \
	  -LDFLAGS -lz -Mdir $(BUILD) -o Vqd_crc > $(BUILD).log 2>&1 || (cat $(BUILD).log; exit 1)

run: build
	$(BUILD)/Vqd_crc $(RUN_ARGS)

clean:
	rm -rf $(BUILD) $(BUILD).log

# Lint the generator and checker; the shared package's unused constants are not this unit's
.PHONY: lint
lint:
	cd $(ROOT) && $(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM -f dv/unit/crc/crc.f --top-module qd_crc
	cd $(ROOT) && slang -q -Weverything -f dv/unit/crc/crc.f --top qd_crc 2>&1 | \
	  { ! grep -E "^rtl/link/qd_crc.sv.*(warning|error)"; }
