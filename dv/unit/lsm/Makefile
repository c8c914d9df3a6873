# Link state machine unit testbench

ROOT  ?= ../../..
BUILD ?= $(ROOT)/build/lsm
SEED  ?= 1

include $(ROOT)/tools/tools.mk
include $(ROOT)/tools/sim.mk
COVERAGE_UNIT := lsm
include $(ROOT)/dv/cov/cov.mk
include $(ROOT)/dv/known.mk

RANDOM_START_MODULES := qd_lsm qd_lsm_phy qd_lsm_sb qd_lsm_lp qd_lsm_round qd_crd qd_fifo

SOURCES = \
  $(ROOT)/rtl/pkg/qd_pkg.sv \
  $(ROOT)/rtl/prim/qd_fifo.sv \
  $(ROOT)/rtl/link/qd_lsm_phy.sv \
  $(ROOT)/rtl/link/qd_lsm_sb.sv \
  $(ROOT)/rtl/link/qd_lsm_lp.sv \
  $(ROOT)/rtl/link/qd_lsm_round.sv \
  $(ROOT)/rtl/link/qd_lsm.sv \
  $(ROOT)/rtl/link/qd_crd.sv \
  $(ROOT)/dv/chk/qd_lsm_chk.sv \
  $(ROOT)/dv/chk/qd_crd_chk.sv \
  $(ROOT)/dv/chk/qd_crd_loop_chk.sv \
  qd_lsm_tb_pkg.sv \
  qd_lsm_tb_sb.sv \
  qd_lsm_tb_phy.sv \
  qd_lsm_tb_die.sv \
  qd_lsm_tb.sv

.PHONY: all test build sim clean

# Run the testbench in Verilator, then in the simulator
all:
	@passed=0; failed=0; \
	for pass in test:Verilator sim:simulator; do \
	  if $(MAKE) --no-print-directory $${pass%%:*}; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); echo "== $${pass#*:} FAILED"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

test: build
	@$(KNOWN_RUN) verilator $(BUILD)/obj$(COVERAGE_SUFFIX)/Vqd_lsm_tb +verilator+seed+$(SEED) +verilator+error+limit+1000 \
	  $(call coverage_file,seed$(SEED))

# Compile and run the same testbench in the simulator, with the units started from random values
sim:
	@$(KNOWN_RUN) simulator $(SIM_RUN) $(SOURCES) --top qd_lsm_tb --timescale 1ns/1ps $(call SIM_SEED_OPTS,$(SEED)) \
	  $(call SIM_RANDOM_START_OPTS,$(SEED),$(RANDOM_START_MODULES))

build: $(BUILD)/obj$(COVERAGE_SUFFIX)/Vqd_lsm_tb

$(BUILD)/obj$(COVERAGE_SUFFIX)/Vqd_lsm_tb: $(SOURCES)
	@mkdir -p $(BUILD)
	verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND $(COVERAGE_FLAGS) \
	  --timescale 1ns/1ps --top-module qd_lsm_tb -Mdir $(BUILD)/obj$(COVERAGE_SUFFIX) $(SOURCES)

clean:
	rm -rf $(BUILD)/obj
