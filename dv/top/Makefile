# Top-level testbench

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD ?= $(ROOT)/build/verif
VERILATOR ?= verilator
FILELIST ?= $(ROOT)/rtl/qd.f
CHECKERS := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/chk/chk.f))
RTL := $(addprefix $(ROOT)/,$(shell cat $(FILELIST)))
JOBS ?= $(shell nproc)
TRACE ?= 0
SCALE ?= 1
PAR ?= 6
CXX ?= g++
SANITIZE ?= 0

# A coverage build also counts the corner case cover points, in Verilator only
COVERAGE_UNIT := top
include $(ROOT)/dv/cov/cov.mk
COVER_POINTS := $(if $(filter 1,$(COVERAGE)),$(ROOT)/dv/cov/qd_cov_points.sv)

TESTS ?= link_up:1 link_up_skew_host:2 link_up_skew_home:3 directed_coherent:1 \
  random_coherent:11 random_coherent:12 random_coherent:13 random_coherent:14 stall:15 \
  latency:1 throughput:1 retrain:41 retrain_slow_sideband:42 reset_host:21 reset_home:22 first_cycle:1 link_reset:51 errors:31 errors_heavy:32 \
  errors_long:33 counters:61 full_buffer_ack:62 full_buffer_timer:63 seq_wrap:64 retrain_credits:65 retrain_nested:66 \
  fatal_encoding:67 fatal_credit:68 fatal_retrain:69 fatal_retrain_oneway:70 fatal_peer:71 r1_straddle:72 \
  r2_snoop_unknown:73 r4_skew_host:74 r4_skew_home:75 late_seq_sync:76 degrade_retrain_credits:77 \
  degrade_retrain_in_resync:78 rb_corrected:79 rb_uncorrectable:80 lp_entry_exit:81 lp_both:82 lp_peer_streams:83 \
  lp_port_at_drain_end:84 lp_port_at_drain_start:133 lp_drain_faults:85 lp_reset:86 lp_wake_one_sided:87 resync_sideband_limits:88 resync_sideband_limits_x8:89 \
  axi_directed:1 axi_random:81 axi_random:82 axi_random_stall:83 axi_ids:84 stream_directed:1 stream_random:85 \
  axi_mixed:86 axi_mixed_errors:87 axi_link_reset:88 axi_reset_host:89 axi_reset_home:90 axi_first_cycle:1 \
  stream_reset:91 axi_burst_edges:92 axi_degrade:93 lp_axi:94 axi_reset_reopen:95 \
  axi_first_cycle_out:1 axi_attributes:96 axi_device:97 axi_non_modifiable:98 axi_exclusive:99 \
  axi_exclusive_link_reset:130 axi_exclusive_retrain:131 axi_reset_on_take:132 \
  tag_directed:101 tag_random_sync:102 tag_random_async:103 tag_random_evict:120 tag_random_evict:121 \
  tag_partial_store_fill_victim:104 tag_sync_mismatch_read_behind:105 tag_held_write_mc_stall:106 \
  tag_plain_write_behind_check:107 tag_tracker_full:108 tag_mshrs_busy:109 tag_range_ops:110 tag_range_ops:111 \
  tag_reset_home:112 tag_link_reset_stores:113 tag_fault_overflow:114 tag_fault_overflow:115 tag_first_cycle:116 \
  tag_fetch_then_store:117 tag_ecc_single:118 tag_ecc_double:119 tag_damaged_store:122 tag_damaged_flush:123 \
  tag_ecc_meta:124 tag_fill_held_line:125 tag_range_writebacks:126 tag_shared_dram:127 tag_checked_slow_memory:128 \
  tag_checked_miss_sync:133 tag_checked_miss_async:134 \
  credit_edges:201 crdinit_take:202 take_reset_x16:203 take_reset_x8:204 take_retrain_x16:205 take_retrain_x8:206 \
  rx_commit_window_x16:207 rx_commit_window_x8:208 link_reset_mid_flit_x16:301 link_reset_mid_flit_x8:302 \
  link_reset_new_flit_x8:307 reset_mid_flit:303 apb_reset_access:304 reset_link_up_rx_x16:305 reset_link_up_rx_x8:306 \
  lp_nak_at_quiet:301 replay_timeout_lowered:302 nak_count_link_reset_x16:308 nak_count_link_reset_x8:309 \
  nak_count_link_fall_x16:341 nak_count_link_fall_x8:342 nak_at_grant:343
TARGETS ?= targets_latency:1 targets_latency_checked_write:1 targets_throughput:1 targets_goodput:1 targets_axi_rate:1 \
  targets_axi_share:1 targets_axi_latency:1 targets_tag_flush:1 targets_tag_checked_throughput:1
# The simulator's build of the harness runs many times slower, so it runs a short list; Verilator runs them all.
# credit_edges is left out, because it takes about 50 minutes in the simulator.
SIM_TESTS ?= link_up:1 directed_coherent:1 latency:1 first_cycle:1 stream_directed:1 axi_first_cycle:1 tag_directed:101 \
  tag_fetch_then_store:117 tag_checked_miss_sync:133 \
  axi_device:97 axi_exclusive_link_reset:130 axi_exclusive_retrain:131 axi_reset_on_take:132

HARNESS := $(addprefix $(ROOT)/dv/top/,qd_tb.cpp)
VLT := $(ROOT)/dv/top/qd_tb.vlt
HEADERS := $(wildcard $(ROOT)/dv/top/*.h)
OBJ := $(BUILD)/obj$(if $(filter 1,$(TRACE)),_trace)$(COVERAGE_SUFFIX)$(if $(filter 1,$(SANITIZE)),_sanitize)
BIN := $(OBJ)/Vqd_top
LOGS := $(BUILD)/logs
SIM_OBJ := $(ROOT)/build/sim/top
SIM_BIN := $(SIM_OBJ)/Vqd_top
SIM_LOGS := $(ROOT)/build/sim/top_logs

include $(ROOT)/tools/tools.mk

# Compile the model's evaluation code at -O1 and its one-time set-up code unoptimized. At -O2 a few of the large
# generated files take several minutes each to compile, for tests that run only about a tenth faster.
OPT_FAST ?= -O1
OPT_SLOW ?= -O0
OPT_GLOBAL ?= -O2

VFLAGS := --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique -Wno-fatal +define+QD_RAM_INJECT \
  --top-module qd_top -CFLAGS "-std=c++17 -I$(ROOT)/dv/top" -LDFLAGS -lz \
  -MAKEFLAGS OPT_FAST=$(OPT_FAST) -MAKEFLAGS OPT_SLOW=$(OPT_SLOW) -MAKEFLAGS OPT_GLOBAL=$(OPT_GLOBAL)
ifeq ($(TRACE),1)
VFLAGS += --trace-fst
endif

# SANITIZE=1 builds the harness and the model with the address and undefined-behaviour sanitizers
ifeq ($(SANITIZE),1)
VFLAGS += -CFLAGS -fsanitize=address,undefined -CFLAGS -fno-omit-frame-pointer -LDFLAGS -fsanitize=address,undefined
endif

.PHONY: all build test targets checks selftest sim sim-build clean

# Run the model self-test, the tests and target checks in Verilator, and the tests in the simulator. The
# simulator's pass builds and runs beside the others from the start, and its output is printed after theirs.
SIM_PASS_LOG := $(SIM_OBJ)_pass.log

all:
	@mkdir -p $(dir $(SIM_PASS_LOG)); \
	rm -f $(SIM_PASS_LOG).rc; \
	echo "Starting the simulator's pass, output in $(SIM_PASS_LOG)"; \
	( $(MAKE) --no-print-directory sim > $(SIM_PASS_LOG) 2>&1; echo $$? > $(SIM_PASS_LOG).rc ) & \
	passed=0; failed=0; \
	for pass in selftest:self-test checks:Verilator sim:simulator; do \
	  if [ $${pass%%:*} = sim ]; then \
	    wait; \
	    cat $(SIM_PASS_LOG); \
	    status=$$(cat $(SIM_PASS_LOG).rc 2> /dev/null || echo 1); \
	  else \
	    $(MAKE) --no-print-directory $${pass%%:*}; status=$$?; \
	  fi; \
	  if [ $$status -eq 0 ]; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); echo "== $${pass#*:} FAILED"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

build: $(BIN)

$(BIN): CHECKERS += $(COVER_POINTS)
$(BIN): $(HARNESS) $(VLT) $(HEADERS) $(CHECKERS) $(FILELIST) $(RTL) $(COVER_POINTS)
	@mkdir -p $(OBJ)
	@echo "Building the top-level testbench in $(OBJ)"
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) -f $(FILELIST) $(VLT) $(CHECKERS) $(HARNESS) -Mdir $(OBJ) -o Vqd_top \
	  > $(BUILD)/build.log 2>&1 || (tail -n 40 $(BUILD)/build.log; exit 1)

# Each test runs as its own process, so a crash fails only that test
test:
	@$(MAKE) --no-print-directory build || echo "testbench build failed, every test fails"
	@bash $(ROOT)/dv/top/run_tests.sh $(BIN) $(LOGS) $(SCALE) $(PAR) $(TESTS)

targets:
	@$(MAKE) --no-print-directory build || echo "testbench build failed, every target check fails"
	@bash $(ROOT)/dv/top/run_tests.sh $(BIN) $(LOGS) $(SCALE) $(PAR) $(TARGETS)

# Run the tests and the target checks from one pool, so that the long target checks start early
checks:
	@$(MAKE) --no-print-directory build || echo "testbench build failed, every test and target check fails"
	@bash $(ROOT)/dv/top/run_tests.sh $(BIN) $(LOGS) $(SCALE) $(PAR) $(TESTS) $(TARGETS)

# Build the same harness with the simulator and run the short list in it
sim-build: $(SIM_BIN)

$(SIM_BIN): $(HARNESS) $(VLT) $(HEADERS) $(CHECKERS) $(FILELIST) $(RTL)
	@mkdir -p $(SIM_OBJ)
	@echo "Building the top-level testbench for the simulator in $(SIM_OBJ)"
	cd $(ROOT) && $(SIM_VERILATE) $(VFLAGS) -f $(FILELIST) $(VLT) $(CHECKERS) $(HARNESS) -Mdir $(SIM_OBJ) -o Vqd_top \
	  > $(SIM_OBJ).log 2>&1 || (tail -n 40 $(SIM_OBJ).log; exit 1)

sim:
	@$(MAKE) --no-print-directory sim-build || echo "simulator build failed, every test fails"
	@TEST_SECONDS=$(ROOT)/dv/top/sim_test_seconds.txt \
	  bash $(ROOT)/dv/top/run_tests.sh $(SIM_BIN) $(SIM_LOGS) $(SCALE) $(PAR) $(SIM_TESTS)

selftest: $(BUILD)/qd_selftest
	$(BUILD)/qd_selftest

$(BUILD)/qd_selftest: $(ROOT)/dv/top/qd_selftest.cpp $(HEADERS)
	@mkdir -p $(BUILD)
	$(CXX) -std=c++17 -O2 -Wall -o $@ $(ROOT)/dv/top/qd_selftest.cpp -lz

clean:
	rm -rf $(OBJ) $(LOGS) $(BUILD)/qd_selftest $(BUILD)/build.log $(SIM_OBJ) $(SIM_OBJ).log $(SIM_LOGS)
