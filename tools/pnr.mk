# Commands of layout, equivalence and netlist simulation

LAYPNR  ?= $(shell command -v laypnr)
EQCHECK ?= eqcheck

# Threads of one unit's layout, and of one equivalence check
PNR_THREADS ?= 2
EQ_THREADS  ?= 1
EQ_WALL_S   ?= 3600

# Synthesis of unit $(1) for layout from the macro-free list $(2) into folder $(3), with parameters $(4) and the
# inner stages kept for the equivalence check
PNR_SYNTH_CMD = \
  SYNTH_TOP='$(1)' \
  PNR_UNIT='$(1)' \
  SYNTH_FILE_LIST='$(2)' \
  SYNTH_SDC='$(PNR_SDC)' \
  SYNTH_OUT='$(3)' \
  SYNTH_CELL_LIBS='$(SLOW_LIB_FILES)' \
  SYNTH_MACRO_LIBS='$(or $(MACRO_LIB_FILES),none)' \
  SYNTH_DONT_USE='$(DONT_USE_CELLS)' \
  SYNTH_THREADS='$(PNR_THREADS)' \
  SYNTH_PARAMS='$(or $(4),none)' \
  SYNTH_EFFORT='$(SYNTH_EFFORT)' \
  SYNTH_STAGES='$(3)/stages' \
  SYNTH_AIM='1' \
  $(GATESYN) --run-record $(3)/run.json tools/synth.tcl

# The stock flow on unit $(1) with netlist $(2), in folder $(3)
# Its stages run one after another, with none of the calling make's options, because some of its rules have
# outputs that another rule does not name.
PNR_FLOW_CMD = \
  MAKEFLAGS= $(MAKE) --no-print-directory -j1 -C $(3) -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
    PNR_UNIT=$(1) \
    PNR_NETLIST=$(abspath $(2)) \
    OPENROAD_EXE=$(LAYPNR) \
    NUM_CORES=$(PNR_THREADS)

# Reference of unit $(1) from the macro-free list $(2), written to $(3), with parameters $(4)
EQ_REF_CMD = \
  $(GATESYN) ref \
    --top $(1) \
    $(foreach lib,$(SLOW_LIB_FILES) $(MACRO_LIB_FILES),--lib $(lib)) \
    $(foreach macro,$(MACROS),--blackbox $(macro)) \
    $(foreach parameter,$(4),-G $(parameter)) \
    --findings $(3).found \
    -o $(3) \
    $$(cat $(2))

# Keys added to the job of one unit, written with no blank after the colon
# qd_reset clears its flops from its own synchronizer, and eqcheck cannot pair free registers for its glitch rule
# (control-hazard, no partner of its own). That unit drops the rule and takes controls: plain, which refuses a
# clock or clear that does not come from one input or the last stage of one synchronizer through buffers,
# inverters and tied gates.
EQ_JOB_KEYS_qd_reset = control_rule:off controls:plain

# Job of unit $(1), whose inputs lie in the folder in/ beside the job file $(2). An unknown value of the
# reference must hold whatever value the netlist gives it.
define EQ_JOB_CMD
  { \
    echo "input_paths:"; \
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
    echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
    echo "verilog_design1_top: '$(1)'"; \
    echo "verilog_design2_top: '$(1)'"; \
    echo "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(SLOW_LIB_FILES) $(MACRO_LIB_FILES),'$(lib)'))]"; \
    echo "mode: replace"; \
    echo "golden_x: free"; \
    echo "coarse_cells: true"; \
    echo "clock: ['clk']"; \
    echo "hints: ['in/stages']"; \
    echo "threads: $(EQ_THREADS)"; \
    echo "budget_wall_s: $(EQ_WALL_S)"; \
    echo "report_json: eq.json"; \
    $(foreach key,$(EQ_JOB_KEYS_$(1)),echo "$(subst :,: ,$(key))";) \
  } > $(2)
endef
comma := ,

# Equivalence check of the job in folder $(1); only exit 0 is a proof
# The check fails without running where the reference's findings list an unknown value of the RTL (an index past
# the end of an array, an undriven net, z, or a case taken as full or parallel). A constant x is left to the proof,
# which must hold for every value of it: the reference writes one as the default of a mux whose branches never
# meet, such as an if chain on exclusive conditions in front of a register's enable.
EQ_X_KINDS = ^(x|z|undriven|full_case|parallel_case)
EQ_X_KEPT  = ^x Const
EQ_CHECK_CMD = \
  cd $(1) && \
  { test -f in/ref.v.found || { echo "equiv: no findings of the reference"; exit 1; }; } && \
  if grep -E '$(EQ_X_KINDS) ' in/ref.v.found | grep -vE '$(EQ_X_KEPT) '; then \
    echo "equiv: the reference has the unknown values above"; exit 1; \
  fi && \
  $(EQCHECK) --config job.yaml

# Synthesis of the top level from the macro-free list $(1) into folder $(2), with the units $(3) kept as black boxes
STA_SYNTH_CMD = \
  SYNTH_TOP='$(TOP)' \
  SYNTH_FILE_LIST='$(1)' \
  SYNTH_SDC='$(SDC)' \
  SYNTH_OUT='$(2)' \
  SYNTH_CELL_LIBS='$(SLOW_LIB_FILES)' \
  SYNTH_MACRO_LIBS='$(or $(MACRO_LIB_FILES),none)' \
  SYNTH_DONT_USE='$(DONT_USE_CELLS)' \
  SYNTH_THREADS='$(PNR_THREADS)' \
  SYNTH_PARAMS='$(or $(PARAMS),none)' \
  SYNTH_EFFORT='$(SYNTH_EFFORT)' \
  SYNTH_BLACKBOXES='$(3)' \
  SYNTH_AIM='1' \
  $(GATESYN) --run-record $(2)/run.json tools/synth.tcl

# Joined timing at corner $(1) with the libraries $(2), on the top-level netlist $(3) and the routed units in the
# folders $(4) (% for the unit), written to folder $(5)
STA_CMD = \
  env \
  STA_CORNER='$(1)' \
  STA_LIBS='$(2)' \
  STA_TOP='$(TOP)' \
  STA_TOP_NETLIST='$(3)' \
  STA_SDC='$(SDC)' \
  STA_UNITS='$(LAYOUT_UNITS)' \
  STA_RESULTS='$(4)' \
  STA_UNCERTAINTY='$(STA_UNCERTAINTY)' \
  STA_PATHS='$(STA_PATHS)' \
  STA_OUT='$(5)' \
  $(LAYPNR) -no_init -threads $(PNR_THREADS) -exit pnr/sta.tcl

# ASAP7 cell models for netlist simulation, timing blocks left out
GLS_CELL_DIR    = $(PLATFORM_DIR)/verilog/stdcell
GLS_CELL_MODELS = $(wildcard $(GLS_CELL_DIR)/*_RVT_*.v) $(GLS_CELL_DIR)/empty.v

# Build the two-die C++ testbench $(3) on netlist $(1) with the macro models, in folder $(2)
GLS_BUILD_CMD = \
  $(POPPY) verilate --cc --exe --build -j $(PNR_THREADS) -Wno-fatal -Wno-lint -Wno-style \
    +define+QD_RAM_INJECT --top-module qd_top \
    -CFLAGS "-std=c++17 -I$(abspath dv/top)" -LDFLAGS -lz \
    -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 \
    $(GLS_CELL_MODELS) $(MODEL_FILES) $(1) $(3) -Mdir $(2) -o Vqd_top

# Run the four-state testbench $(2) on netlist $(1) from unknown initial values, timing blocks off
XCHECK_RUN_CMD = \
  $(POPPY) sim -nospecify --top qd_xcheck_tb --seed 1 $(GLS_CELL_MODELS) $(MODEL_FILES) $(1) $(2)
