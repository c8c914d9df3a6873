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

SHELL := bash
.SHELLFLAGS := -o pipefail -c

.PHONY: all versions lint test test-summary elab model formal synth clean FORCE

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
	  $(1) > $(2)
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
	  --exclusions dv/cov/exclusions.txt --known $(KNOWN_ISSUES) --out $(COVERAGE_OUT) --target $(COVERAGE_TARGET)

# Elaboration check
elab: FORCE
	$(call need_file,$(FILE_LIST),elab)
	$(call flatten_list,$(FILE_LIST),$(BUILD)/elab/design.f)
	@echo "elab: synthesis reads $(TOP) and checks for latches, loops, undriven and multiply driven nets"
	@$(call ELAB_CMD,$(BUILD)/elab/design.f,$(BUILD)/elab)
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
