# Packer unit test

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD := $(ROOT)/build/txpk/unit
VERILATOR ?= verilator
RUN_ARGS ?= +verilator+rand+reset+2

SOURCES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/unit/txpk/txpk.f))
HARNESS := $(ROOT)/dv/unit/txpk/tb_qd_txpk.cpp
HEADERS := $(ROOT)/dv/unit/txpk/txpk_flit.h

.PHONY: all run build clean

all: run

build: $(BUILD)/Vqd_txpk

$(BUILD)/Vqd_txpk: $(SOURCES) $(HARNESS) $(HEADERS)
	@mkdir -p $(BUILD)
	@echo "Building the packer testbench in $(BUILD)"
	cd $(ROOT) && $(VERILATOR) --cc --exe --build -j 2 --assert -Wno-fatal \
	  --x-assign unique --x-initial unique \
	  -f dv/unit/txpk/txpk.f --top-module qd_txpk $(HARNESS) \
	  -CFLAGS -O1 -CFLAGS -I$(ROOT)/dv/unit/txpk -Mdir $(BUILD) -o Vqd_txpk > $(BUILD).log 2>&1 || \
	  (cat $(BUILD).log; exit 1)

run: build
	$(BUILD)/Vqd_txpk $(RUN_ARGS)

clean:
	rm -rf $(BUILD) $(BUILD).log
