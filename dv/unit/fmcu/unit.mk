FMCU_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
FMCU_ROOT := $(abspath $(FMCU_UNIT_DIR)/../../..)
BUILD ?= $(FMCU_ROOT)/build
FMCU_BUILD := $(abspath $(BUILD))/fmcu

FMCU_RTL := \
	$(FMCU_ROOT)/rtl/cit_pkg.sv \
	$(FMCU_ROOT)/rtl/cit_fp_pkg.sv \
	$(FMCU_ROOT)/rtl/cit_fp32_mul.sv \
	$(FMCU_ROOT)/rtl/cit_fp32_add.sv \
	$(FMCU_ROOT)/rtl/cit_fmcu_dpu.sv \
	$(FMCU_ROOT)/rtl/cit_fmcu_mid.sv \
	$(FMCU_ROOT)/rtl/cit_fmcu.sv \
	$(FMCU_ROOT)/rtl/checkers/cit_fmcu_checker.sv \
	$(FMCU_ROOT)/dv/unit/fmcu/fmcu_tb_top.sv

FMCU_CPP := \
	$(FMCU_ROOT)/dv/unit/fmcu/fmcu_tb.cpp \
	$(FMCU_ROOT)/dv/model/cit_numerics.cpp

FMCU_SIM := $(FMCU_BUILD)/obj/Vfmcu_tb_top

.PHONY: test-fmcu
UNIT_TESTS += test-fmcu

$(FMCU_SIM): $(FMCU_RTL) $(FMCU_CPP) $(FMCU_ROOT)/dv/model/cit_numerics.h
	mkdir -p $(FMCU_BUILD)
	verilator --cc --exe --build -j 2 --assert \
	  --x-assign unique --x-initial unique \
	  -CFLAGS -O2 -CFLAGS -I$(FMCU_ROOT)/dv/model -Wno-fatal \
	  --top-module fmcu_tb_top -Mdir $(FMCU_BUILD)/obj \
	  $(FMCU_RTL) $(FMCU_CPP) > $(FMCU_BUILD)/build.log 2>&1 \
	  || (cat $(FMCU_BUILD)/build.log; exit 1)

test-fmcu: $(FMCU_SIM)
	$(FMCU_SIM) +verilator+rand+reset+2 +verilator+seed+11 | tee $(FMCU_BUILD)/test.log
	@grep -q '^PASS' $(FMCU_BUILD)/test.log
