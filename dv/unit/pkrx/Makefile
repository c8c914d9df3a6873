# Packer and unpacker pair test

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD := $(ROOT)/build/txpk/pkrx
VERILATOR ?= verilator
RUN_ARGS ?= +verilator+rand+reset+2
VFLAGS := --cc --exe --build -j 2 --assert -Wno-fatal --x-assign unique --x-initial unique \
  -CFLAGS -O1 -CFLAGS -I$(ROOT)/dv/unit/txpk

SOURCES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/unit/pkrx/pkrx.f))
HARNESS := $(ROOT)/dv/unit/pkrx/tb_qd_pkrx.cpp
HEADERS := $(ROOT)/dv/unit/txpk/txpk_flit.h

.PHONY: all run build clean

all: run

build: $(BUILD)/coh/Vpkrx $(BUILD)/axi/Vpkrx_axi

# The coherent build is the shipped configuration; the second adds the AXI and stream kinds
$(BUILD)/coh/Vpkrx: $(SOURCES) $(HARNESS) $(HEADERS)
	@mkdir -p $(BUILD)/coh
	@echo "Building the pair testbench (coherent kinds)"
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) -f dv/unit/pkrx/pkrx.f --top-module qd_pkrx_tb \
	  -GAXI_STR_EN=1\'b0 --prefix Vpkrx $(HARNESS) -Mdir $(BUILD)/coh -o Vpkrx > $(BUILD)/coh.log 2>&1 \
	  || (cat $(BUILD)/coh.log; exit 1)

$(BUILD)/axi/Vpkrx_axi: $(SOURCES) $(HARNESS) $(HEADERS)
	@mkdir -p $(BUILD)/axi
	@echo "Building the pair testbench (every kind)"
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) -f dv/unit/pkrx/pkrx.f --top-module qd_pkrx_tb \
	  -GAXI_STR_EN=1\'b1 -CFLAGS -DQD_PKRX_AXI --prefix Vpkrx_axi $(HARNESS) -Mdir $(BUILD)/axi \
	  -o Vpkrx_axi > $(BUILD)/axi.log 2>&1 || (cat $(BUILD)/axi.log; exit 1)

run: build
	$(BUILD)/coh/Vpkrx $(RUN_ARGS)
	$(BUILD)/axi/Vpkrx_axi $(RUN_ARGS)

clean:
	rm -rf $(BUILD) $(BUILD)/coh.log $(BUILD)/axi.log
