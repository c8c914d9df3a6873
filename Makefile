# Quantock-D2D

TOP       ?= qd_top
FILE_LIST ?= rtl/qd.f
MODEL_DIR ?= rtl/models
SDC       ?= syn/qd_top.sdc
PARAMS    ?=
BUILD     ?= build

# Every file in the model folder is the simulation model of one macro of the same name
MODEL_FILES := $(sort $(wildcard $(MODEL_DIR)/*.sv))
MACROS      := $(basename $(notdir $(MODEL_FILES)))

include syn/asap7.mk
include tools/tools.mk
include tools/pnr.mk

SHELL := bash
.SHELLFLAGS := -o pipefail -c

.PHONY: all versions lint test test-summary elab model formal synth pnr equiv sta gls xcheck clean FORCE

all: lint test elab

# Check that a named input exists
define need_file
	@test -f $(1) || { echo "$(2): $(1) does not exist"; exit 1; }
endef

# Flatten nested file lists into one word a line and leave out the macro models
define flatten_list
	@mkdir -p $(dir $(2))
	@awk -v macros="$(MACROS)" ' \
	  function expand(path,   line, status, count, i, words, folder, base) { \
	    while ((status = (getline line < path)) > 0) { \
	      sub(/\/\/.*/, "", line); \
	      if (line ~ /^[ \t]*#/) continue; \
	      count = split(line, words); \
	      for (i = 1; i <= count; i++) { \
	        if (words[i] == "-f") { expand(words[++i]); continue } \
	        if (words[i] == "-F") { folder = path; sub(/[^\/]*$$/, "", folder); expand(folder words[++i]); continue } \
	        base = words[i]; sub(/.*\//, "", base); sub(/\.s?v$$/, "", base); \
	        if (!(base in macro)) print words[i]; \
	      } \
	    } \
	    if (status < 0) { print "cannot read " path > "/dev/stderr"; exit 1 } \
	    close(path); \
	  } \
	  BEGIN { count = split(macros, names); for (i = 1; i <= count; i++) macro[names[i]] = 1; expand(ARGV[1]); exit }' \
	  $(1) > $(2).tmp && mv $(2).tmp $(2)
endef

# Versions of the tools that CI needs
versions: FORCE
	@for command in verilator slang $(SYNTH_TOOL) $(SIM_TOOL); do \
	  command -v $$command > /dev/null || { echo "versions: $$command is not on PATH"; exit 1; }; \
	done
	@verilator --version
	@slang --version
	@$(SYNTH_VERSION_CMD)
	@$(SIM_VERSION_CMD)

# Lint
# Lint covers the simulation build and the synthesis build, which defines SYNTHESIS. Verilator and slang read the
# macro models in both builds, because they need a body for every instance and the models carry the pin names and
# widths of the macros' Liberty views. Synthesis and the elaboration check take the macros as black boxes instead.
LINT_BUILDS   := simulation synthesis
LINT_DEFINES_simulation :=
LINT_DEFINES_synthesis  := +define+SYNTHESIS

lint: $(foreach build,$(LINT_BUILDS),lint-verilator-$(build) lint-slang-$(build))

lint-verilator-%: FORCE
	$(call need_file,$(FILE_LIST),lint)
	@echo "lint: Verilator -Wall, $* build of $(TOP)"
	@verilator --lint-only --quiet -Wall --top-module $(TOP) $(LINT_DEFINES_$*) $(addprefix -G,$(PARAMS)) lint/verilator.vlt -f $(FILE_LIST)
	@echo "lint: Verilator, $* build clean"

lint-slang-%: FORCE
	$(call need_file,$(FILE_LIST),lint)
	@echo "lint: slang, $* build of $(TOP)"
	@slang --quiet --top $(TOP) $(LINT_DEFINES_$*) $(addprefix -G ,$(PARAMS)) -f lint/slang.f -f $(FILE_LIST)
	@echo "lint: slang, $* build clean"

# Tests
# Each test folder has a Makefile whose default target builds and runs its tests, prints a RESULT line for each, and
# fails on a failure that is not a known issue. Known issues are listed by test, never by folder: the unit folders'
# in dv/known_issues.txt as folder, test and reason, and the top level's in dv/top/known_issues.txt.
TEST_ROOT    ?= dv
TEST_DIRS    := $(patsubst %/,%,$(sort $(wildcard $(TEST_ROOT)/unit/*/)) $(wildcard $(TEST_ROOT)/top/))
TEST_NAMES   := $(patsubst $(TEST_ROOT)/%,%,$(TEST_DIRS))
# Start the top-level folder first, because its build and tests take longest
TEST_RESULTS := $(foreach name,$(filter top,$(TEST_NAMES)) $(filter-out top,$(TEST_NAMES)),$(BUILD)/test/$(name).result)
TEST_JOBS    ?= $(shell nproc)
TEST_TIMEOUT ?= 3600
KNOWN_ISSUES := $(TEST_ROOT)/known_issues.txt

test: FORCE
	@$(if $(filter 1,$(COVERAGE)),rm -rf $(COVERAGE_DATA); echo "test: counting coverage into $(COVERAGE_DATA)")
	@$(MAKE) --no-print-directory $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(TEST_JOBS)) test-summary \
	  $(COVERAGE_ARGS)

$(BUILD)/test/%.result: FORCE
	@mkdir -p $(dir $@)
	@echo "test: $* started"
	@start=$$(date +%s); \
	if [ -f $(TEST_ROOT)/$*/Makefile ]; then \
	  timeout $(TEST_TIMEOUT) $(MAKE) --no-print-directory -C $(TEST_ROOT)/$* > $(BUILD)/test/$*.log 2>&1; status=$$?; \
	else \
	  echo "$(TEST_ROOT)/$* has no Makefile" > $(BUILD)/test/$*.log; status=1; \
	fi; \
	seconds=$$(( $$(date +%s) - start )); \
	echo "$$status $$seconds" > $@; \
	if [ $$status -eq 0 ]; then word=passed; elif [ $$status -eq 124 ]; then word="timed out"; else word=failed; fi; \
	echo "test: $* $$word in $$seconds s"

test-summary: $(TEST_RESULTS)
	@passed=0; failed=0; unexpected=0; \
	echo "test: summary"; \
	for name in $(TEST_NAMES); do \
	  read -r status seconds < $(BUILD)/test/$$name.result; \
	  log=$(BUILD)/test/$$name.log; \
	  unlisted=$$(awk -f dv/unlisted.awk $$log); \
	  if [ $$status -eq 0 ] && [ -z "$$unlisted" ]; then \
	    passed=$$((passed + 1)); \
	    printf '  PASS  %-24s %5s s\n' "$$name" "$$seconds"; \
	    grep -E '^(KNOWN ISSUE|REMOVABLE) ' $$log | sort -u | sed 's/^/        /'; \
	  else \
	    failed=$$((failed + 1)); unexpected=$$((unexpected + 1)); \
	    printf '  FAIL  %-24s %5s s  log %s\n' "$$name" "$$seconds" "$$log"; \
	    if [ -n "$$unlisted" ]; then \
	      echo "$$unlisted" | sed 's/^/        not a known issue: /'; \
	    else \
	      tail -n 20 $$log | sed 's/^/        /'; \
	    fi; \
	  fi; \
	done; \
	if [ -z "$(TEST_NAMES)" ]; then echo "test: no test folder under $(TEST_ROOT)/unit or $(TEST_ROOT)/top"; unexpected=1; fi; \
	if [ -f $(KNOWN_ISSUES) ]; then \
	  while read -r folder test reason; do \
	    case "$$folder" in ''|'#'*|coverage/*) continue;; esac; \
	    if [ -z "$$reason" ] || [ "$$folder" = top ] || [ ! -f $(TEST_ROOT)/$$folder/Makefile ]; then \
	      echo "test: $(KNOWN_ISSUES) lists '$$folder $$test', which names no unit folder, test and reason"; \
	      unexpected=$$((unexpected + 1)); \
	    elif echo " $(TEST_NAMES) " | grep -q " $$folder " && \
	      ! grep -q "^RESULT $$folder $$test: " $(BUILD)/test/$$folder.log; then \
	      echo "test: $(KNOWN_ISSUES) lists $$folder $$test, which its folder did not run"; \
	      unexpected=$$((unexpected + 1)); \
	    fi; \
	  done < $(KNOWN_ISSUES); \
	fi; \
	echo "$$passed passed, $$failed failed"; \
	test $$unexpected -eq 0

# Coverage
# With COVERAGE=1 every test folder builds its Verilator testbenches to count lines, branches and cover points.
# COVERAGE is 1 by default when coverage is among the goals, so that make test in the same call leaves the counts
# and each testbench is built and run once. make coverage runs the tests of a folder itself only when the folder
# left no counts, unless one of its tests is a known issue, because a run stopped by a failed assertion writes none. It
# then merges the counts and fails on a shortfall or a missed cover point not listed as a known issue.
COVERAGE        ?= $(if $(filter coverage,$(MAKECMDGOALS)),1,0)
COVERAGE_DATA   ?= $(abspath $(BUILD))/cov/data
COVERAGE_OUT    ?= $(BUILD)/cov
COVERAGE_TARGET ?= 90
COVERAGE_ARGS   := COVERAGE=$(COVERAGE) COVERAGE_DATA=$(COVERAGE_DATA)

# Other checkouts of the same sources that counted into COVERAGE_DATA, named as in the counts' absolute paths
COVERAGE_CHECKOUTS ?=

.PHONY: coverage

coverage: FORCE
	@missing=""; \
	for name in $(TEST_NAMES); do \
	  ls $(COVERAGE_DATA)/$$(basename $$name)/*.dat > /dev/null 2>&1 || \
	    grep -q "^$$name " $(KNOWN_ISSUES) 2> /dev/null || missing="$$missing $$name"; \
	done; \
	if [ -n "$$missing" ]; then \
	  echo "coverage: no counts from$$missing, running their tests"; \
	  $(MAKE) --no-print-directory $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(TEST_JOBS)) test-summary \
	    COVERAGE=1 COVERAGE_DATA=$(COVERAGE_DATA) TEST_NAMES="$$missing" || exit 1; \
	fi
	@python3 dv/cov/report.py --data $(COVERAGE_DATA) --benches "$(TEST_NAMES)" \
	  --exclusions dv/cov/exclusions.txt --known $(KNOWN_ISSUES) --out $(COVERAGE_OUT) --target $(COVERAGE_TARGET) \
	  $(addprefix --other-checkout ,$(COVERAGE_CHECKOUTS))

# Elaboration check
elab: FORCE
	$(call need_file,$(FILE_LIST),elab)
	$(call flatten_list,$(FILE_LIST),$(BUILD)/elab/design.f)
	@echo "elab: synthesis reads $(TOP) and checks for latches, loops, undriven and multiply driven nets, and reads past the end of an array"
	@$(call ELAB_CMD,$(BUILD)/elab/design.f,$(BUILD)/elab) 2>&1 | tee $(BUILD)/elab/elab.log
	@$(call ELAB_LOG_CHECK,$(BUILD)/elab/elab.log)
	@echo "elab: $(TOP) clean"

# Synthesis
SYNTH_DIR ?= $(BUILD)/synth

synth: FORCE
	$(call need_file,$(FILE_LIST),synth)
	@test -d "$(LIB_DIR)" || { echo "synth: no ASAP7 libraries in '$(LIB_DIR)' (set FLOW_HOME)"; exit 1; }
	@for lib in $(MACRO_LIB_FILES); do test -f $$lib || { echo "synth: no Liberty view $$lib for a macro model"; exit 1; }; done
	$(call flatten_list,$(FILE_LIST),$(SYNTH_DIR)/design.f)
	@echo "synth: $(TOP) for ASAP7 at the slow corner, reports in $(SYNTH_DIR)"
	@$(call SYNTH_CMD,$(SYNTH_DIR)/design.f,$(SYNTH_DIR)) 2>&1 | tee $(SYNTH_DIR)/synth.log

# Layout
# Each unit is synthesized and laid out alone, with its own macros, from one flow configuration and one SDC,
# because the whole design is far too large for one run. PNR_JOBS units run at once, each on PNR_THREADS threads.
# Start the units that take longest first, so that the short ones fill in behind them.
PNR_CONFIG ?= pnr/config.mk
PNR_SDC    ?= pnr/qd_unit.sdc
# Every unit of the design, which the joined timing always takes whole
LAYOUT_UNITS := qd_cport qd_tagc qd_txpk qd_axib qd_tagx qd_strm qd_rxup qd_crc qd_flt qd_rply qd_crd qd_lsm \
  qd_reset
PNR_UNITS    ?= $(LAYOUT_UNITS)
PNR_JOBS   ?= 4
PNR_DIR    ?= $(BUILD)/pnr

# Parameters of a unit as the top level sets them
PNR_PARAMS_qd_rxup = AXI_STR_EN=1

# Report a step's time into the unit's time file
define pnr_time
	echo "$(2) $$(( $$(date +%s) - $(3) ))" >> $(PNR_DIR)/$(1)/seconds.txt
endef

pnr: FORCE
	$(call need_file,$(FILE_LIST),pnr)
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "pnr: no ASAP7 platform under '$(FLOW_HOME)'"; exit 1; }
	$(call flatten_list,$(FILE_LIST),$(PNR_DIR)/design.f)
	@echo "pnr: laying out $(words $(PNR_UNITS)) units, $(PNR_JOBS) at a time"
	@status=0; $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(foreach unit,$(PNR_UNITS),pnr-$(unit)) || status=1; \
	python3 pnr/report.py --work $(PNR_DIR) $(PNR_UNITS) && exit $$status || exit 1

pnr-%: FORCE
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/in $(PNR_DIR)/$*/flow
	@echo "pnr: $* synthesis started"
	@start=$$(date +%s); \
	$(call PNR_SYNTH_CMD,$*,$(PNR_DIR)/design.f,$(PNR_DIR)/$*/in,$(PNR_PARAMS_$*)) > $(PNR_DIR)/$*/synth.log 2>&1 || \
	  { echo "pnr: $* synthesis failed, log $(PNR_DIR)/$*/synth.log"; exit 1; }; \
	$(call pnr_time,$*,synthesis,$$start)
	@echo "pnr: $* layout started"
	@start=$$(date +%s); \
	$(call PNR_FLOW_CMD,$*,$(PNR_DIR)/$*/in/$*.v,$(PNR_DIR)/$*/flow) > $(PNR_DIR)/$*/flow.log 2>&1 || \
	  { echo "pnr: $* layout failed, log $(PNR_DIR)/$*/flow.log"; tail -n 20 $(PNR_DIR)/$*/flow.log; exit 1; }; \
	$(call pnr_time,$*,layout,$$start)
	@echo "pnr: $* done in $$(awk '{ total += $$2 } END { print total }' $(PNR_DIR)/$*/seconds.txt) s"

# Equivalence of each routed netlist with its RTL
# The checker takes no input through a symbolic link or in its working folder, so each unit's inputs are copied
# into the folder in/ below the job file.
equiv: FORCE
	@echo "equiv: checking $(words $(PNR_UNITS)) routed units, $(PNR_JOBS) at a time"
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(foreach unit,$(PNR_UNITS),equiv-$(unit)); status=$$?; \
	for unit in $(PNR_UNITS); do \
	  printf '  %-10s %s\n' $$unit "$$(cat $(PNR_DIR)/$$unit/eq.result 2> /dev/null || echo 'not run')"; \
	done; \
	exit $$status

equiv-%: FORCE
	@rm -f $(PNR_DIR)/$*/eq.result
	@netlist=$(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v; \
	test -f $$netlist || { echo "equiv: no routed netlist of $* (run make pnr)"; echo "FAILED, no routed netlist" > $(PNR_DIR)/$*/eq.result; exit 1; }; \
	test -d $(PNR_DIR)/$*/in/stages || { echo "equiv: no synthesis stages of $* (run make pnr)"; echo "FAILED, no stages" > $(PNR_DIR)/$*/eq.result; exit 1; }; \
	cp $$netlist $(PNR_DIR)/$*/in/routed.v
	@echo "equiv: $* started"
	@start=$$(date +%s); \
	$(call EQ_REF_CMD,$*,$(PNR_DIR)/design.f,$(PNR_DIR)/$*/in/ref.v,$(PNR_PARAMS_$*)) > $(PNR_DIR)/$*/ref.log 2>&1 || \
	  { echo "equiv: $* reference failed, log $(PNR_DIR)/$*/ref.log"; echo "FAILED, no reference" > $(PNR_DIR)/$*/eq.result; exit 1; }; \
	$(call EQ_JOB_CMD,$*,$(PNR_DIR)/$*/job.yaml); \
	( $(call EQ_CHECK_CMD,$(PNR_DIR)/$*) ) > $(PNR_DIR)/$*/eq.log 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	echo "equiv $$seconds" >> $(PNR_DIR)/$*/seconds.txt; \
	if [ $$status -eq 0 ]; then \
	  echo "equivalent in $$seconds s" > $(PNR_DIR)/$*/eq.result; echo "equiv: $* equivalent in $$seconds s"; \
	else \
	  echo "FAILED, exit $$status after $$seconds s, log $(PNR_DIR)/$*/eq.log" > $(PNR_DIR)/$*/eq.result; \
	  echo "equiv: $* FAILED with exit $$status, log $(PNR_DIR)/$*/eq.log"; tail -n 5 $(PNR_DIR)/$*/eq.log; exit 1; \
	fi

# Joined timing of the routed units
# A netlist of the top level, synthesized with the units as black boxes, joins the routed units, which are timed
# with their parasitics. Each corner runs alone, one after the other, since each has clock delays of its own.
STA_DIR         ?= $(BUILD)/sta
STA_CORNERS     ?= WC BC
STA_UNCERTAINTY ?= 50
STA_PATHS       ?= 20
STA_LIBS_WC      = $(SLOW_LIB_FILES) $(MACRO_LIB_FILES)
STA_LIBS_BC      = $(FAST_LIB_FILES) $(MACRO_LIB_FILES)
STA_RESULTS      = $(PNR_DIR)/%/flow/results/asap7/%/base
STA_TIMER       ?= /usr/bin/time

sta: FORCE
	$(call need_file,$(FILE_LIST),sta)
	@test -x $(STA_TIMER) || { echo "sta: no $(STA_TIMER) to measure the runs"; exit 1; }
	@status=0; \
	for unit in $(LAYOUT_UNITS); do \
	  results=$$(echo '$(STA_RESULTS)' | sed "s/%/$$unit/g"); \
	  if ! grep -qs '^layout ' $(PNR_DIR)/$$unit/seconds.txt; then \
	    echo "sta: the layout of $$unit did not finish (run make pnr)"; status=1; continue; \
	  fi; \
	  for file in 6_final.v 6_final.spef; do \
	    test -s $$results/$$file || { echo "sta: $$results/$$file does not exist"; status=1; }; \
	  done; \
	done; \
	exit $$status
	@rm -rf $(STA_DIR) && mkdir -p $(STA_DIR)/top
	$(call flatten_list,$(FILE_LIST),$(STA_DIR)/design.f)
	@echo "sta: synthesizing $(TOP) with the $(words $(LAYOUT_UNITS)) units as black boxes"
	@start=$$(date +%s); \
	$(call STA_SYNTH_CMD,$(STA_DIR)/design.f,$(STA_DIR)/top,$(LAYOUT_UNITS)) > $(STA_DIR)/top/synth.log 2>&1 || \
	  { echo "sta: synthesis failed, log $(STA_DIR)/top/synth.log"; exit 1; }; \
	echo "sta: synthesis took $$(( $$(date +%s) - start )) s"
	@python3 pnr/sta_top.py --netlist $(STA_DIR)/top/$(TOP).v --out $(STA_DIR)/$(TOP).v --results '$(STA_RESULTS)' \
	  $(foreach unit,$(LAYOUT_UNITS),$(addprefix --parameter $(unit):,$(PNR_PARAMS_$(unit)))) $(LAYOUT_UNITS)
	@$(foreach corner,$(STA_CORNERS),$(MAKE) --no-print-directory sta-$(corner) &&) true
	@python3 pnr/sta_report.py --work $(STA_DIR) --corners "$(STA_CORNERS)" $(LAYOUT_UNITS)

sta-%: FORCE
	@test -n "$(STA_LIBS_$*)" || { echo "sta: no libraries for corner $*"; exit 1; }
	@mkdir -p $(STA_DIR)/$*
	@echo "sta: timing at $*, log $(STA_DIR)/$*/sta.log"
	@$(STA_TIMER) -f '%e %M' -o $(STA_DIR)/$*/usage.txt \
	  $(call STA_CMD,$*,$(STA_LIBS_$*),$(STA_DIR)/$(TOP).v,$(STA_RESULTS),$(STA_DIR)/$*) > $(STA_DIR)/$*/sta.log 2>&1 || \
	  { echo "sta: timing at $* failed, log $(STA_DIR)/$*/sta.log"; tail -n 20 $(STA_DIR)/$*/sta.log; exit 1; }
	@grep '^sta:' $(STA_DIR)/$*/sta.log

# Netlist simulation
# The whole design is synthesized once for both targets. make gls runs the two-die C++ testbench with both dies as
# netlists, and make xcheck starts two joined netlist dies from unknown values in four states and checks that every
# control output is known in every cycle after reset.
GLS_DIR     ?= $(BUILD)/gls
GLS_NETLIST ?= $(GLS_DIR)/synth/$(TOP).v
GLS_TESTS   ?= link_up:1 directed_coherent:1 axi_directed:1 stream_directed:1 tag_directed:101
GLS_HARNESS := $(abspath dv/top/qd_tb.cpp)
XCHECK_TB   := dv/gls/qd_xcheck_tb.sv
XCHECK_PKGS := rtl/pkg/qd_pkg.sv

$(GLS_DIR)/synth/$(TOP).v: $(FILE_LIST) $(SDC) $(shell find rtl -name '*.sv')
	@echo "gls: synthesizing $(TOP) into $(GLS_DIR)/synth"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory synth SYNTH_DIR=$(GLS_DIR)/synth > $(GLS_DIR).synth.log 2>&1 || \
	  { echo "gls: synthesis failed, log $(GLS_DIR).synth.log"; exit 1; }; \
	echo "gls: synthesis took $$(( $$(date +%s) - start )) s"

gls: FORCE
	@mkdir -p $(GLS_DIR)
	@$(MAKE) --no-print-directory $(GLS_NETLIST)
	@echo "gls: building the two-die testbench on the netlist in $(GLS_DIR)/obj"
	@start=$$(date +%s); \
	$(call GLS_BUILD_CMD,$(abspath $(GLS_NETLIST)),$(abspath $(GLS_DIR))/obj,$(GLS_HARNESS)) > $(GLS_DIR)/build.log 2>&1 || \
	  { echo "gls: testbench build failed, log $(GLS_DIR)/build.log"; tail -n 20 $(GLS_DIR)/build.log; exit 1; }; \
	echo "gls: build took $$(( $$(date +%s) - start )) s"
	@start=$$(date +%s); \
	bash dv/top/run_tests.sh $(GLS_DIR)/obj/Vqd_top $(GLS_DIR)/logs 1 1 $(GLS_TESTS); status=$$?; \
	echo "gls: tests took $$(( $$(date +%s) - start )) s"; \
	exit $$status

xcheck: FORCE
	@mkdir -p $(GLS_DIR)
	@$(MAKE) --no-print-directory $(GLS_NETLIST)
	@echo "xcheck: $(TOP) netlist from unknown values, log $(GLS_DIR)/xcheck.log"
	@start=$$(date +%s); \
	$(call XCHECK_RUN_CMD,$(GLS_NETLIST),$(XCHECK_PKGS) $(XCHECK_TB)) > $(GLS_DIR)/xcheck.log 2>&1; status=$$?; \
	grep '^xcheck:' $(GLS_DIR)/xcheck.log; \
	echo "xcheck: took $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ] || ! grep -q '^xcheck: passed' $(GLS_DIR)/xcheck.log; then \
	  echo "xcheck: FAILED, log $(GLS_DIR)/xcheck.log"; tail -n 10 $(GLS_DIR)/xcheck.log; exit 1; \
	fi

# Murphi models
MODEL_SCRIPTS ?= $(sort $(wildcard dv/model/*.sh))
MODEL_TIMEOUT ?= 600

model: FORCE
	@test -n "$(MODEL_SCRIPTS)" || { echo "model: no model script in dv/model"; exit 1; }
	@status=0; \
	for script in $(MODEL_SCRIPTS); do \
	  echo "model: $$script"; \
	  timeout $(MODEL_TIMEOUT) sh $$script $(BUILD)/model || status=1; \
	done; \
	exit $$status

# Formal proofs
# Each job file in formal/ is one proof. A failed, errored, undecided, timed-out or unreadable proof fails the target.
FORMAL_FILES   ?= $(sort $(wildcard formal/*.sby))
FORMAL_JOBS    ?= 2
FORMAL_TIMEOUT ?= 300

formal: FORCE
	@command -v sby > /dev/null || { echo "formal: sby is not on PATH"; exit 1; }
	@command -v yosys > /dev/null || { echo "formal: yosys is not on PATH"; exit 1; }
	@test -n "$(FORMAL_FILES)" || { echo "formal: no job file in formal/"; exit 1; }
	@echo "formal: $(words $(FORMAL_FILES)) proofs, $(FORMAL_JOBS) at a time"
	@mkdir -p $(BUILD)/formal
	@printf '%s\n' $(FORMAL_FILES) | \
	  xargs -P $(FORMAL_JOBS) -I {} bash formal/prove.sh {} $(BUILD)/formal $(FORMAL_TIMEOUT) || \
	  { echo "formal: FAILED"; exit 1; }
	@echo "formal: every proof passed"

# Mutants
# Every row of the mutant table runs against its own test in a copy of the sources under $(BUILD)/mutants
MUTANT_JOBS    ?= $(shell nproc)
MUTANT_TIMEOUT ?= 2400

.PHONY: mutants

# When make test ran earlier in the same make call, without -k, it has passed, because make stops at a failed
# target, so the mutant runs skip the unchanged tests
goals_before = $(if $(2),$(if $(filter $(1),$(firstword $(2))),,$(firstword $(2)) \
  $(call goals_before,$(1),$(wordlist 2,$(words $(2)),$(2)))))
MUTANT_BASELINE := $(if $(findstring k,$(firstword -$(MAKEFLAGS))),,$(if \
  $(filter test,$(call goals_before,mutants,$(MAKECMDGOALS))),QD_TESTS_PASSED=1))

# The mutant runs never count coverage, even when make was called with COVERAGE=1
mutants: FORCE
	@$(MUTANT_BASELINE) COVERAGE=0 MAKEFLAGS="$(filter-out COVERAGE=%,$(MAKEFLAGS))" python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --work $(BUILD)/mutants

clean:
	rm -rf $(BUILD)

FORCE:
