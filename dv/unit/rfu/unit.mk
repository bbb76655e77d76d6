RFU_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
RFU_ROOT := $(abspath $(RFU_UNIT_DIR)/../../..)
BUILD ?= $(RFU_ROOT)/build
RFU_BUILD := $(abspath $(BUILD))/rfu

RFU_RTL := \
	$(RFU_ROOT)/rtl/cit_pkg.sv \
	$(RFU_ROOT)/rtl/cit_fp_pkg.sv \
	$(RFU_ROOT)/rtl/cit_tables_pkg.sv \
	$(RFU_ROOT)/rtl/cit_fp32_mul.sv \
	$(RFU_ROOT)/rtl/cit_fp32_add.sv \
	$(RFU_ROOT)/rtl/cit_ram_1r1w.sv \
	$(RFU_ROOT)/rtl/cit_pair_bank.sv \
	$(RFU_ROOT)/rtl/cit_rfu_rfe.sv \
	$(RFU_ROOT)/rtl/cit_rfu_rowsum.sv \
	$(RFU_ROOT)/rtl/cit_rfu_scores.sv \
	$(RFU_ROOT)/rtl/cit_rfu_rescale.sv \
	$(RFU_ROOT)/rtl/cit_rfu.sv \
	$(RFU_ROOT)/rtl/checkers/cit_rfu_checker.sv \
	$(RFU_ROOT)/dv/unit/rfu/rfu_tb_top.sv

RFU_CPP := \
	$(RFU_ROOT)/dv/unit/rfu/rfu_tb.cpp \
	$(RFU_ROOT)/dv/model/cit_numerics.cpp

RFU_SIM := $(RFU_BUILD)/obj/Vrfu_tb_top
RFU_SIM_NOSKIP := $(RFU_BUILD)/obj_noskip/Vrfu_tb_top
RFU_VENV := $(RFU_BUILD)/venv
RFU_VERILATOR = verilator --cc --exe --build -j 2 --assert \
	  --x-assign unique --x-initial unique \
	  -CFLAGS -O2 -CFLAGS -I$(RFU_ROOT)/dv/model -CFLAGS -std=c++17 -Wno-fatal \
	  --top-module rfu_tb_top

.PHONY: test-rfu
UNIT_TESTS += test-rfu

$(RFU_SIM): $(RFU_RTL) $(RFU_CPP) $(RFU_ROOT)/dv/model/cit_numerics.h
	mkdir -p $(RFU_BUILD)
	$(RFU_VERILATOR) -Mdir $(RFU_BUILD)/obj $(RFU_RTL) $(RFU_CPP) > $(RFU_BUILD)/build.log 2>&1 \
	  || (cat $(RFU_BUILD)/build.log; exit 1)

# The build without skipping has no zero detector, and the bench's reference follows it.
$(RFU_SIM_NOSKIP): $(RFU_RTL) $(RFU_CPP) $(RFU_ROOT)/dv/model/cit_numerics.h
	mkdir -p $(RFU_BUILD)
	$(RFU_VERILATOR) -GHAS_SKIP=0 -CFLAGS -DRFU_HAS_SKIP=0 -Mdir $(RFU_BUILD)/obj_noskip \
	  $(RFU_RTL) $(RFU_CPP) > $(RFU_BUILD)/build_noskip.log 2>&1 \
	  || (cat $(RFU_BUILD)/build_noskip.log; exit 1)

$(RFU_VENV)/.installed:
	mkdir -p $(RFU_BUILD)
	python3 -m venv $(RFU_VENV)
	$(RFU_VENV)/bin/pip install --quiet softfloatpy
	touch $@

test-rfu: $(RFU_SIM) $(RFU_SIM_NOSKIP) $(RFU_VENV)/.installed
	$(RFU_SIM) +verilator+rand+reset+2 +verilator+seed+5 \
	  +update-dump=$(RFU_BUILD)/update_edge.txt | tee $(RFU_BUILD)/test.log
	@grep -q '^PASS' $(RFU_BUILD)/test.log
	$(RFU_VENV)/bin/python $(RFU_UNIT_DIR)/check_update.py $(RFU_BUILD)/update_edge.txt
	$(RFU_SIM_NOSKIP) +verilator+rand+reset+2 +verilator+seed+6 | tee $(RFU_BUILD)/test_noskip.log
	@grep -q '^PASS' $(RFU_BUILD)/test_noskip.log
