# Coverage switch of the testbench Makefiles
# A Makefile sets COVERAGE_UNIT and VERILATOR before it includes this file.

COVERAGE ?= 0
COVERAGE_DATA ?= $(abspath $(ROOT))/build/cov/data

ifeq ($(COVERAGE),1)
# Keep the counting build apart, so that switching COVERAGE always rebuilds
COVERAGE_SUFFIX := _cov
COVERAGE_FLAGS := --coverage-line --coverage-user -CFLAGS -I$(ROOT)/dv/cov
VERILATOR += $(COVERAGE_FLAGS)
export QD_COVERAGE_DIR := $(COVERAGE_DATA)/$(COVERAGE_UNIT)
$(shell mkdir -p $(QD_COVERAGE_DIR))
else
COVERAGE_SUFFIX :=
COVERAGE_FLAGS :=
endif

# Plus argument that names the counts file of run $(1) of a binary built with --binary
coverage_file = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(QD_COVERAGE_DIR)/$(1).dat)
