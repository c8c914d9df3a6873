# Tag checker with the tag cache, unit testbench

ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD = $(ROOT)/build/tagxc$(COVERAGE_SUFFIX)
SEEDS ?= 1 2
SIM_SEED ?= 1

include $(ROOT)/tools/tools.mk
include $(ROOT)/tools/sim.mk
COVERAGE_UNIT := tagxc
include $(ROOT)/dv/cov/cov.mk
include $(ROOT)/dv/known.mk

SOURCES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/unit/tagxc/tagxc.f))
RANDOM_START_MODULES := qd_tagx qd_tagx_trk qd_tagx_trk_res qd_tagx_rdat qd_tagx_pick qd_tagx_issue qd_rqueue qd_fifo_2w qd_cport_merge qd_tagc
BINARY = $(BUILD)/obj/Vqd_tagx_tb_cache

.PHONY: all run build sim clean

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

build: $(BINARY)

$(BINARY): $(SOURCES)
	@mkdir -p $(BUILD)
	@echo "Building the tag checker and tag cache testbench in $(BUILD)"
	cd $(ROOT) && verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND $(COVERAGE_FLAGS) \
	  --x-assign unique --x-initial unique --timescale 1ns/1ps --top-module qd_tagx_tb_cache -Mdir $(BUILD)/obj \
	  -f dv/unit/tagxc/tagxc.f > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

# Every seed runs in turn from random flop values
run: build
	@passed=0; failed=0; \
	for seed in $(SEEDS); do \
	  if $(KNOWN_RUN) seed$$seed $(BINARY) +verilator+rand+reset+2 +verilator+error+limit+100 +verilator+seed+$$seed +seed=$$seed \
	    $(call coverage_file,seed$$seed); then \
	    passed=$$((passed+1)); else failed=$$((failed+1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# The simulator runs one seed with the units started from random values
sim:
	cd $(ROOT) && $(KNOWN_RUN) simulator $(SIM_RUN) -f dv/unit/tagxc/tagxc.f --top qd_tagx_tb_cache --timescale 1ns/1ps \
	  $(call SIM_SEED_OPTS,$(SIM_SEED)) $(call SIM_RANDOM_START_OPTS,$(SIM_SEED),$(RANDOM_START_MODULES)) \
	  +seed=$(SIM_SEED)

clean:
	rm -rf $(BUILD)
