# Commands of the synthesis, elaboration and simulation tools

GATESYN ?= gatesyn
POPPY   ?= poppy

TOOL_THREADS ?= $(shell nproc)
SYNTH_EFFORT ?= medium
# Buffer every signal that reaches 16 or more data pins of registers and macros, as layout will
SYNTH_PIN_TREES ?= 16
# Aim at 85% of the period by synthesis's estimate of the layout. The estimate counts on the buffers and cell sizes
# that layout adds, and the timing report of make synth counts none of them.
SYNTH_AIM ?= 0.85

# Synthesis of $(TOP) from the macro-free list $(1) into folder $(2)
SYNTH_CMD = \
  SYNTH_TOP='$(TOP)' \
  PNR_UNIT='$(TOP)' \
  SYNTH_FILE_LIST='$(1)' \
  SYNTH_SDC='$(SDC)' \
  SYNTH_OUT='$(2)' \
  SYNTH_CELL_LIBS='$(SLOW_LIB_FILES)' \
  SYNTH_MACRO_LIBS='$(or $(MACRO_LIB_FILES),none)' \
  SYNTH_DONT_USE='$(DONT_USE_CELLS)' \
  SYNTH_THREADS='$(TOOL_THREADS)' \
  SYNTH_PARAMS='$(PARAMS)' \
  SYNTH_EFFORT='$(SYNTH_EFFORT)' \
  SYNTH_PIN_TREES='$(SYNTH_PIN_TREES)' \
  SYNTH_AIM='$(SYNTH_AIM)' \
  $(GATESYN) --run-record $(2)/run.json tools/synth.tcl

# Elaboration check of $(TOP) from the macro-free list $(1), with the macro models as trusted black boxes
ELAB_CMD = \
  $(GATESYN) --run-record $(2)/run.json lint \
    --top $(TOP) \
    --rules chip \
    --no-latches \
    --threads $(TOOL_THREADS) \
    $(addprefix -G ,$(PARAMS)) \
    $(foreach model,$(MODEL_FILES),--ours $(model)) \
    $(foreach macro,$(MACROS),--blackbox $(macro)) \
    -f $(1)

# Warnings in the elaboration log $(1) that fail the check: a read that can pass the end of an array, whose value
# differs between simulation and the netlist
ELAB_REFUSED = SV-276
ELAB_LOG_CHECK = \
  if grep -E '\[($(subst $(eval) ,|,$(ELAB_REFUSED)))\]' $(1); then \
    echo "elab: a read can pass the end of an array (lines above)"; exit 1; \
  fi

# The simulator, for test Makefiles that include this file
SIM_RUN      = $(POPPY) sim
SIM_VERILATE = $(POPPY) verilate

# Synthesis tool, for the check that CI can run
SYNTH_TOOL        = $(GATESYN)
SYNTH_VERSION_CMD = $(GATESYN) --version

# Simulator, for the check that CI can run
SIM_TOOL        = $(POPPY)
SIM_VERSION_CMD = $(POPPY) --version
