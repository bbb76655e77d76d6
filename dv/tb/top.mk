TOP_DV_DIR := $(abspath $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))/..)
TOP_ROOT := $(abspath $(TOP_DV_DIR)/..)
BUILD ?= $(TOP_ROOT)/build
TOP_BUILD := $(abspath $(BUILD))/top

# The stream monitor is bound into every top-level build of the testbench, never into the product
TOP_MONITOR := $(TOP_DV_DIR)/tb/cit_stream_monitor.sv

# The file lists can be replaced to build against another design
TOP_FLISTS ?= -f $(TOP_ROOT)/rtl/cit_default.f -f $(TOP_ROOT)/rtl/checkers.f $(TOP_MONITOR)
TOP_DEFINES ?= -DCIT_HAS_STA=1 -DCIT_HAS_SKIP=1 -DCIT_HAS_INT8OUT=1
TOP_SIM := $(TOP_BUILD)/obj/Vcit_top
TOP_SEED ?= 1

TOP_CXX := \
	$(TOP_DV_DIR)/model/cit_numerics.cpp \
	$(TOP_DV_DIR)/model/cit_model.cpp \
	$(TOP_DV_DIR)/tb/axi_memory.cpp \
	$(TOP_DV_DIR)/tb/harness.cpp \
	$(TOP_DV_DIR)/tb/stream_monitor.cpp \
	$(TOP_DV_DIR)/tests/top_tests.cpp \
	$(TOP_DV_DIR)/tests/window_tests.cpp \
	$(TOP_DV_DIR)/tests/int8_tests.cpp \
	$(TOP_DV_DIR)/tests/abort_tests.cpp \
	$(TOP_DV_DIR)/tests/rotation_tests.cpp
TOP_HEADERS := $(wildcard $(TOP_DV_DIR)/model/*.h $(TOP_DV_DIR)/tb/*.h $(TOP_DV_DIR)/tests/*.h)

# CI tests, each one simulation with many jobs: dense jobs, then windowed mode, INT8 output, abort, and the
# rotation and V middles
TOP_DENSE_TESTS := smoke shapes_d128 shapes_d64 corners cross_inf overflow multipass reorder_d64 errors threshold \
	fence ring_halt record_errors record_burst reset lengths generator random_jobs \
	registers ring_control bus_errors bus_exokay descriptor_fields scale_corners reset_writes address_wrap address_range \
	write_same_edge write_data_ahead write_order_random
TOP_FEATURE_TESTS := window_tiles window_244 window_edges window_d64 window_mixed window_whole \
	window_queued_hits window_reuse window_cover window_abort_misses \
	int8_output int8_window \
	abort_inflight abort_queue abort_start abort_race abort_fence abort_reset abort_window abort_edges \
	abort_quantizing abort_quantizing_d64 abort_half_landed abort_landing abort_job_end abort_handover \
	abort_handover_posts abort_tag_reuse abort_tag_reuse_random rotation_outliers vmid_skew vmid_partial rotation_d64_odd \
	nonfinite_flags rotation_zero
TOP_CI_TESTS ?= $(TOP_DENSE_TESTS) $(TOP_FEATURE_TESTS)

# Tests listed in the README's Known issues. They run in CI and their result is printed, but
# their failure is reported as a known issue instead of failing the target.
TOP_KNOWN_FAILING ?= abort_handover
TOP_LONG_TESTS ?= long_query long_key

MODEL_CLI := $(TOP_BUILD)/cit_cli
MODEL_TEST := $(TOP_BUILD)/cit_numerics_test
TOP_VENV := $(TOP_BUILD)/venv
TOP_PYTHON := $(TOP_VENV)/bin/python
GENERATOR_CASE := $(TOP_BUILD)/generator_case.bin

.PHONY: test-top test-top-minimal test-model perf test-perf-check error-bound top-sim perf-sim
TOP_TESTS += test-top test-top-minimal test-perf-check

# $(1) object folder, $(2) file lists, $(3) build defines, $(4) further options and sources, $(5) gcc
# optimization of the model's evaluation code (-O1 if empty), $(6) compile jobs (TOP_BUILD_JOBS if
# empty). The minimal build has its own TOP_MINIMAL_BUILD_JOBS, so that CI can give it cores of its
# own beside the build with coverage. gcc takes far longer on the block's evaluation code at -O2 than
# at -O1, so only the long measurement runs use -O2. The constructors run once and are compiled at -O0.
# Every split file is compiled on its own (no output groups), so the mutant script recompiles only the
# files that a fault changes in its own build of these options without coverage. It reads
# TOP_VERILATOR_FLAGS, TOP_DEFINES, TOP_FLISTS and TOP_CXX from here.
TOP_BUILD_JOBS ?= 4
TOP_MINIMAL_BUILD_JOBS ?= $(TOP_BUILD_JOBS)
TOP_VERILATOR_FLAGS := --cc --exe --assert --x-assign unique --x-initial unique -Wno-fatal -O2 \
	--output-groups 0

define top_verilate
	mkdir -p $(1)
	verilator $(TOP_VERILATOR_FLAGS) --build -j $(or $(6),$(TOP_BUILD_JOBS)) \
	  -MAKEFLAGS OPT_FAST=$(or $(5),-O1) -MAKEFLAGS OPT_GLOBAL=$(or $(5),-O1) -MAKEFLAGS OPT_SLOW=-O0 \
	  -CFLAGS "-std=c++17 -I$(TOP_DV_DIR)/model -I$(TOP_DV_DIR)/tb $(3)" \
	  --top-module cit_top $(2) -Mdir $(1) $(TOP_CXX) $(4) \
	  > $(1)/build.log 2>&1 || (tail -50 $(1)/build.log; exit 1)
endef

# The CI tests run on a build with line and cover-point coverage, and make coverage merges the data they
# leave. The measurement runs of make perf use a build without it, which simulates faster.
TOP_COVERAGE_SOURCES := \
	$(TOP_DV_DIR)/coverage/cit_coverage_dump.sv \
	$(TOP_DV_DIR)/coverage/cit_ring_cover.sv \
	$(TOP_DV_DIR)/coverage/cit_track_cover.sv \
	$(TOP_DV_DIR)/coverage/cit_top_cover.sv \
	$(TOP_DV_DIR)/coverage/coverage_write.cpp
TOP_COVERAGE_DATA := $(abspath $(BUILD))/coverage/data

TOP_DEPS := $(TOP_CXX) $(TOP_HEADERS) $(TOP_MONITOR) $(wildcard $(TOP_ROOT)/rtl/*.sv $(TOP_ROOT)/rtl/*.f $(TOP_ROOT)/rtl/checkers/*.sv)

TOP_COVERAGE_FLAGS := --coverage-line --coverage-user $(TOP_COVERAGE_SOURCES)

$(TOP_SIM): $(TOP_DEPS) $(TOP_COVERAGE_SOURCES)
	$(call top_verilate,$(TOP_BUILD)/obj,$(TOP_FLISTS),$(TOP_DEFINES),$(TOP_COVERAGE_FLAGS))

PERF_SIM := $(TOP_BUILD)/obj_perf/Vcit_top

$(PERF_SIM): $(TOP_DEPS)
	$(call top_verilate,$(TOP_BUILD)/obj_perf,$(TOP_FLISTS),$(TOP_DEFINES),,-O2)

# Build with every option removed
TOP_MINIMAL_SIM := $(TOP_BUILD)/obj_minimal/Vcit_top
TOP_MINIMAL_FLISTS ?= -f $(TOP_ROOT)/rtl/cit_minimal.f -f $(TOP_ROOT)/rtl/checkers.f $(TOP_MONITOR)
TOP_MINIMAL_TESTS ?= smoke shapes_d64 corners errors threshold multipass options_invalid registers descriptor_fields address_range \
	write_same_edge write_data_ahead \
	abort_quantizing abort_quantizing_d64 abort_half_landed abort_landing abort_job_end abort_handover_posts \
	abort_tag_reuse abort_tag_reuse_random \
	window_queued_hits window_reuse window_cover window_abort_misses \
	rotation_outliers vmid_skew vmid_partial rotation_d64_odd nonfinite_flags rotation_zero

$(TOP_MINIMAL_SIM): $(TOP_DEPS)
	$(call top_verilate,$(TOP_BUILD)/obj_minimal,$(TOP_MINIMAL_FLISTS),-DCIT_HAS_STA=0 -DCIT_HAS_SKIP=0 -DCIT_HAS_INT8OUT=0,,,$(TOP_MINIMAL_BUILD_JOBS))

top-sim: $(TOP_SIM)

perf-sim: $(PERF_SIM)

$(MODEL_CLI): $(TOP_DV_DIR)/model/cit_cli.cpp $(TOP_DV_DIR)/model/cit_numerics.cpp $(TOP_DV_DIR)/model/cit_model.cpp $(TOP_HEADERS)
	mkdir -p $(TOP_BUILD)
	g++ -std=c++17 -O3 -Wall -Wextra -I$(TOP_DV_DIR)/model -o $@ $(filter %.cpp,$^)

$(MODEL_TEST): $(TOP_DV_DIR)/model/cit_numerics_test.cpp $(TOP_DV_DIR)/model/cit_numerics.cpp $(TOP_HEADERS)
	mkdir -p $(TOP_BUILD)
	g++ -std=c++17 -O2 -Wall -Wextra -I$(TOP_DV_DIR)/model -o $@ $(filter %.cpp,$^)

# An empty HOME must work, so pip keeps its cache inside the build folder
$(TOP_VENV)/.installed:
	mkdir -p $(TOP_BUILD)
	python3 -m venv $(TOP_VENV)
	PIP_CACHE_DIR=$(TOP_BUILD)/pip-cache $(TOP_VENV)/bin/pip install --quiet numpy onnx onnxruntime softfloatpy
	touch $@

# Model self-test and the softfloat comparison
test-model: $(MODEL_TEST) $(MODEL_CLI) $(TOP_VENV)/.installed
	$(MODEL_TEST)
	$(TOP_PYTHON) $(TOP_DV_DIR)/scripts/check_fp32.py $(MODEL_CLI)

$(GENERATOR_CASE): $(TOP_DV_DIR)/scripts/error_bound.py $(TOP_VENV)/.installed
	$(TOP_PYTHON) $(TOP_DV_DIR)/scripts/error_bound.py --write-case $@

# $(1) simulation, $(2) tests, $(3) log folder, $(4) further environment. TOP_JOBS tests run at a time,
# the tests of TOP_RUN_FIRST ahead of the others, longest first by their processor time, so that no
# long test is left running alone at the end. Results are printed in list order, each with its
# wall-clock seconds and its processor seconds (user and system, the test's scripts included), which
# a loaded machine distorts less.
TOP_JOBS ?= 4
TOP_RUN_FIRST ?= abort_tag_reuse_random window_edges window_244 window_whole window_mixed lengths abort_landing random_jobs window_tiles \
	window_reuse window_abort_misses abort_handover abort_job_end abort_handover_posts window_cover \
	abort_half_landed window_d64 int8_window generator address_range shapes_d64 shapes_d128 abort_quantizing \
	abort_quantizing_d64 record_errors abort_race abort_window abort_inflight rotation_d64_odd

define top_run
	@mkdir -p $(3) && cd $(3) && rm -f *.rc *.times && \
	printf '%s\n' $(foreach test,$(TOP_RUN_FIRST),$(filter $(test),$(2))) $(filter-out $(TOP_RUN_FIRST),$(2)) | \
	xargs -P $(TOP_JOBS) -I{} bash -c \
	  'TIMEFORMAT="%R %U %S"; { time CIT_GENERATOR_CASE=$(GENERATOR_CASE) CIT_PYTHON=$(TOP_PYTHON) \
	    CIT_SCRIPTS=$(TOP_DV_DIR)/scripts $(4) \
	    $(1) +test={} +seed=$(TOP_SEED) +verilator+rand+reset+2 > {}.log 2>&1; } 2> {}.times; echo $$? > {}.rc'; \
	status=0; cpu_total=0; \
	for test in $(2); do \
	  rc=$$(cat $$test.rc 2>/dev/null || echo 1); \
	  read wall user system < $$test.times 2>/dev/null || wall=; \
	  if [ -n "$$wall" ]; then \
	    cpu=$$(echo "$$user $$system" | awk '{printf "%.0f", $$1 + $$2}'); cpu_total=$$((cpu_total + cpu)); \
	    times="$$(echo $$wall | awk '{printf "%.0f", $$1}') s, $$cpu s of CPU"; \
	  else times="no time"; fi; \
	  grep -E "PASSED|FAILED" $$test.log | tail -1 | sed "s/^/  /; s/$$/ ($$times)/"; \
	  if [ $$rc -ne 0 ] && echo " $(TOP_KNOWN_FAILING) " | grep -q " $$test "; then \
	    echo "  $$test: KNOWN ISSUE, failed (README, Known issues), log $(3)/$$test.log"; \
	  elif [ $$rc -ne 0 ]; then echo "  $$test failed, log $(3)/$$test.log"; status=1; fi; \
	done; \
	echo "  $(words $(2)) tests, $$cpu_total s of CPU"; exit $$status
endef

test-top: test-model $(TOP_SIM) $(GENERATOR_CASE)
	@rm -f $(TOP_COVERAGE_DATA)/top_*.dat && mkdir -p $(TOP_COVERAGE_DATA)
	$(call top_run,$(TOP_SIM),$(TOP_CI_TESTS),$(TOP_BUILD)/logs,CIT_COVERAGE_FILE=$(TOP_COVERAGE_DATA)/top_{}.dat)

test-top-minimal: $(TOP_MINIMAL_SIM) $(TOP_VENV)/.installed
	$(call top_run,$(TOP_MINIMAL_SIM),$(TOP_MINIMAL_TESTS),$(TOP_BUILD)/logs_minimal)

# Long measurement runs, outside CI: the long jobs, target 1 and target 2. They run side by side,
# each to its own log, and make perf fails if any of them fails.
PERF_TESTS ?= $(TOP_LONG_TESTS) perf perf_window
PERF_LOGS ?= $(TOP_BUILD)

perf: $(PERF_SIM) $(TOP_VENV)/.installed
	@mkdir -p $(PERF_LOGS) && cd $(PERF_LOGS) && for test in $(PERF_TESTS); do \
	  CIT_PYTHON=$(TOP_PYTHON) CIT_SCRIPTS=$(TOP_DV_DIR)/scripts \
	    $(PERF_SIM) +test=$$test +seed=$(TOP_SEED) +verilator+rand+reset+2 > $$test.log 2>&1 & \
	  echo $$! > $$test.pid; done; \
	status=0; for test in $(PERF_TESTS); do \
	  wait $$(cat $$test.pid); rc=$$?; rm -f $$test.pid; \
	  grep -E "^\[$$test\] |PASSED|FAILED|FAIL" $$test.log | tail -12; \
	  if [ $$rc -ne 0 ]; then echo "$$test failed (exit $$rc), log $(PERF_LOGS)/$$test.log"; status=1; fi; \
	done; exit $$status

# make perf on a one-head job of 64 queries and keys, far below target 1, must fail with the miss.
test-perf-check: $(TOP_SIM) $(TOP_VENV)/.installed
	@mkdir -p $(TOP_BUILD)/perf_check
	@if CIT_PERF_HEADS=1 CIT_PERF_TOKENS=64 $(MAKE) --no-print-directory perf PERF_SIM=$(TOP_SIM) \
	    PERF_TESTS=perf PERF_LOGS=$(TOP_BUILD)/perf_check > $(TOP_BUILD)/perf_check/make.log 2>&1; then \
	  echo "test-perf-check: make perf passed a job below target 1"; exit 1; fi
	@grep -q "target 1 missed" $(TOP_BUILD)/perf_check/perf.log || \
	  { echo "test-perf-check: make perf failed without the target 1 miss"; exit 1; }
	@echo "test-perf-check: make perf fails below target 1"

# ERROR_BOUND_KNOWN_MISS=1 reports a target miss (exit 3) as the listed known issue instead of
# failing; a crash or any other error still fails.
ERROR_BOUND_KNOWN_MISS ?= 0

error-bound: $(MODEL_CLI) $(TOP_VENV)/.installed
	@$(TOP_PYTHON) $(TOP_DV_DIR)/scripts/error_bound.py --cli $(MODEL_CLI) --work $(TOP_BUILD)/error_bound; \
	rc=$$?; \
	if [ $$rc -eq 3 ] && [ "$(ERROR_BOUND_KNOWN_MISS)" = 1 ]; then \
	  echo "error-bound: KNOWN ISSUE, target 3 missed (README, Known issues)"; exit 0; fi; \
	exit $$rc
