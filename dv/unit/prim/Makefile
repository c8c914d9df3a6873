# Primitive unit tests

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD = $(ROOT)/build/prim/tb$(COVERAGE_SUFFIX)
VERILATOR ?= verilator
RUN_ARGS ?= +verilator+rand+reset+2
SIM_SEED ?= 1

include $(ROOT)/tools/tools.mk
include $(ROOT)/tools/sim.mk
COVERAGE_UNIT := prim
include $(ROOT)/dv/cov/cov.mk
include $(ROOT)/dv/known.mk

SOURCES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/prim/prim.f $(ROOT)/dv/unit/prim/chk.f)) \
  $(wildcard $(ROOT)/dv/unit/prim/*.sv)
BENCH_FILES := dv/unit/prim/qd_tb_pkg.sv $(filter-out %/qd_tb_pkg.sv,$(patsubst $(ROOT)/%,%, \
  $(wildcard $(ROOT)/dv/unit/prim/*.sv)))
BINARY = $(BUILD)/Vqd_prim_tb

# The second run lets the queue checker accept drops, and the queue cases overflow on purpose
RUNS := normal overflow
ARGS_normal :=
ARGS_overflow := +qd_rqueue_overflow_ok

# The simulator runs the normal case once in four states, so that an unknown value reaching a check fails it, then
# both cases with the primitives and macro models started from random values
SIM_PARTS := $(basename $(notdir $(filter-out %_pkg.sv,$(shell cat $(ROOT)/rtl/prim/prim.f))))
SIM_RANDOM := $(call SIM_RANDOM_START_OPTS,$(SIM_SEED),$(SIM_PARTS))
SIM_RUNS := four_state random_start overflow
SIM_ARGS_four_state :=
SIM_ARGS_random_start := $(SIM_RANDOM)
SIM_ARGS_overflow := $(SIM_RANDOM) $(ARGS_overflow)

.PHONY: all build run sim clean lint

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
	@echo "Building qd_prim_tb in $(BUILD)"
	@cd $(ROOT) && $(VERILATOR) --binary --timing --assert -j 2 --x-assign unique --x-initial unique \
	  --top-module qd_prim_tb -Mdir $(BUILD) -f rtl/prim/prim.f -f dv/unit/prim/chk.f \
	  $(BENCH_FILES) > $(BUILD).log 2>&1 || (cat $(BUILD).log; exit 1)

run: build
	@passed=0; failed=0; \
	for run in $(RUNS); do \
	  if [ $$run = overflow ]; then args="$(ARGS_overflow)"; else args="$(ARGS_normal)"; fi; \
	  if $(KNOWN_RUN) $$run $(BINARY) $(RUN_ARGS) $$args $(call coverage_file,$$run); then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); echo "== $$run run FAILED"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Compile and run in the simulator, which needs no build folder
sim:
	@passed=0; failed=0; \
	$(foreach run,$(SIM_RUNS), \
	  if (cd $(ROOT) && $(KNOWN_RUN) simulator_$(run) $(SIM_RUN) -f rtl/prim/prim.f -f dv/unit/prim/chk.f \
	    $(BENCH_FILES) --top qd_prim_tb \
	    $(call SIM_SEED_OPTS,$(SIM_SEED)) $(SIM_ARGS_$(run))); then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); echo "== $(subst _, ,$(run)) run FAILED"; \
	  fi;) \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

clean:
	rm -rf $(BUILD) $(BUILD).log

# Lint the primitives at the sizes the tests use, then the testbench with its checkers bound
LINT_VERILATOR := $(VERILATOR) --lint-only -Wall --timing
LINT_SLANG := slang -Werror -Weverything -Wno-unused-def -Wno-unused-package-subroutine
LINT_SIZES := \
  qd_rst_sync: \
  qd_fifo:-GWIDTH=8,-GDEPTH=2 qd_fifo:-GWIDTH=33,-GDEPTH=5 \
  qd_fifo_2w:-GWIDTH=16,-GDEPTH=4 qd_fifo_2w:-GWIDTH=512,-GDEPTH=8 \
  qd_txq:-GWIDTH=16,-GDEPTH=4 qd_txq:-GWIDTH=600,-GDEPTH=6,-GPATCH_W=20 qd_txq:-GWIDTH=24,-GDEPTH=8,-GIN_LANES=1 \
  qd_txq:-GWIDTH=600,-GDEPTH=6,-GPATCH_W=20,-GLATE_CHECK=1 \
  qd_rqueue:-GWIDTH=16,-GDEPTH=256 qd_rqueue:-GWIDTH=160,-GDEPTH=64 qd_rqueue:-GWIDTH=720,-GDEPTH=256 \
  qd_ram_1p:-GDEPTH=64,-GWIDTH=32 qd_ram_1p:-GDEPTH=320,-GWIDTH=300 qd_ram_1p:-GDEPTH=128,-GWIDTH=1152 \
  qd_ram_1p:-GDEPTH=100,-GWIDTH=60 qd_ram_1p_copy:-GDEPTH=64,-GWIDTH=32 qd_ram_1p_copy:-GDEPTH=128,-GWIDTH=1152 \
  qd_ram_1p_copy:-GDEPTH=512,-GWIDTH=600 qd_ram_1r1w:-GDEPTH=32,-GWIDTH=64 qd_ram_1r1w:-GDEPTH=300,-GWIDTH=70 \
  qd_ram_1r1w:-GDEPTH=64,-GWIDTH=100 qd_secded_dec:-GDATA_W=64 qd_secded_dec:-GDATA_W=128

lint:
	@cd $(ROOT) && status=0; \
	for entry in $(LINT_SIZES); do \
	  top=$${entry%%:*}; sizes=$$(echo $${entry#*:} | tr ',' ' '); \
	  echo "lint $$top $$sizes"; \
	  $(LINT_VERILATOR) -f rtl/prim/prim.f --top-module $$top $$sizes || status=1; \
	  $(LINT_SLANG) -q -f rtl/prim/prim.f --top $$top $$sizes || status=1; \
	done; \
	echo "lint qd_prim_tb"; \
	$(LINT_VERILATOR) -f rtl/prim/prim.f -f dv/unit/prim/chk.f $(BENCH_FILES) --top-module qd_prim_tb || status=1; \
	$(LINT_SLANG) -q -f rtl/prim/prim.f -f dv/unit/prim/chk.f $(BENCH_FILES) --top qd_prim_tb || status=1; \
	exit $$status
