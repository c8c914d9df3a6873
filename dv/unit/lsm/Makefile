# Link state machine unit testbench

ROOT  ?= ../../..
BUILD ?= $(ROOT)/build/lsm
SEED  ?= 1

SOURCES = \
  $(ROOT)/rtl/pkg/qd_pkg.sv \
  $(ROOT)/rtl/prim/qd_fifo.sv \
  $(ROOT)/rtl/link/qd_lsm_phy.sv \
  $(ROOT)/rtl/link/qd_lsm_sb.sv \
  $(ROOT)/rtl/link/qd_lsm.sv \
  $(ROOT)/rtl/link/qd_crd.sv \
  $(ROOT)/dv/chk/qd_lsm_chk.sv \
  $(ROOT)/dv/chk/qd_crd_chk.sv \
  qd_lsm_tb_pkg.sv \
  qd_lsm_tb_sb.sv \
  qd_lsm_tb_phy.sv \
  qd_lsm_tb_die.sv \
  qd_lsm_tb.sv

.PHONY: test build clean

test: build
	$(BUILD)/obj/Vqd_lsm_tb +verilator+seed+$(SEED) +verilator+error+limit+1000

build: $(BUILD)/obj/Vqd_lsm_tb

$(BUILD)/obj/Vqd_lsm_tb: $(SOURCES)
	verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND \
	  --timescale 1ns/1ps --top-module qd_lsm_tb -Mdir $(BUILD)/obj $(SOURCES)

clean:
	rm -rf $(BUILD)/obj
