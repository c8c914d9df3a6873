# Tag checker, tag register and fault ring unit testbenches

ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD = $(ROOT)/build/tagx$(COVERAGE_SUFFIX)
SEEDS ?= 1 2 3
SIM_SEED ?= 1

include $(ROOT)/tools/tools.mk
include $(ROOT)/tools/sim.mk
COVERAGE_UNIT := tagx
include $(ROOT)/dv/cov/cov.mk
include $(ROOT)/dv/known.mk

BENCHES := tagx flt
TOP_tagx := qd_tagx_tb
TOP_flt := qd_flt_tb
SOURCES_tagx := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/unit/tagx/tagx.f))
SOURCES_flt := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/unit/tagx/flt.f))
RANDOM_START_tagx := qd_tagx qd_tagx_trk qd_tagx_trk_res qd_tagx_rdat qd_tagx_pick qd_tagx_issue qd_rqueue qd_fifo_2w qd_cport_merge
RANDOM_START_flt := qd_flt qd_flt_tag qd_flt_ring

VERILATE := verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND $(COVERAGE_FLAGS) \
  --x-assign unique --x-initial unique --timescale 1ns/1ps

.PHONY: all run build sim clean

# Run the testbenches in Verilator, then in the simulator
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

build: $(foreach bench,$(BENCHES),$(BUILD)/$(bench)/V$(TOP_$(bench)))

define bench_rule
$(BUILD)/$(1)/V$(TOP_$(1)): $(SOURCES_$(1))
	@mkdir -p $(BUILD)/$(1)
	@echo "Building the $(1) testbench in $(BUILD)/$(1)"
	cd $(ROOT) && $(VERILATE) --top-module $(TOP_$(1)) -Mdir $(BUILD)/$(1) -f dv/unit/tagx/$(1).f \
	  > $(BUILD)/$(1).log 2>&1 || (cat $(BUILD)/$(1).log; exit 1)
endef

$(foreach bench,$(BENCHES),$(eval $(call bench_rule,$(bench))))

# Every seed of every bench runs in turn from random flop values
run: build
	@passed=0; failed=0; \
	for bench in $(BENCHES); do \
	  for seed in $(SEEDS); do \
	    top=$$(test $$bench = tagx && echo $(TOP_tagx) || echo $(TOP_flt)); \
	    if $(KNOWN_RUN) $${bench}_seed$$seed $(BUILD)/$$bench/V$$top \
	      +verilator+rand+reset+2 +verilator+error+limit+100 +verilator+seed+$$seed +seed=$$seed \
	      $(call coverage_file,$${bench}_$$seed); then \
	      passed=$$((passed+1)); else failed=$$((failed+1)); fi; \
	  done; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# The simulator runs one seed of each bench with the units started from random values
define sim_commands
	cd $(ROOT) && $(KNOWN_RUN) simulator_$(1) $(SIM_RUN) -f dv/unit/tagx/$(1).f --top $(TOP_$(1)) \
	  --timescale 1ns/1ps \
	  $(call SIM_SEED_OPTS,$(SIM_SEED)) $(call SIM_RANDOM_START_OPTS,$(SIM_SEED),$(RANDOM_START_$(1))) \
	  +seed=$(SIM_SEED)

endef

sim:
	$(foreach bench,$(BENCHES),$(call sim_commands,$(bench)))

clean:
	rm -rf $(BUILD)
