PQUANT_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
PQUANT_ROOT := $(abspath $(PQUANT_UNIT_DIR)/../../..)
BUILD ?= $(PQUANT_ROOT)/build
PQUANT_BUILD := $(abspath $(BUILD))/pquant

PQUANT_RTL := \
	$(PQUANT_ROOT)/rtl/cit_pkg.sv \
	$(PQUANT_ROOT)/rtl/cit_fp_pkg.sv \
	$(PQUANT_ROOT)/rtl/cit_tables_pkg.sv \
	$(PQUANT_ROOT)/rtl/cit_fp32_mul.sv \
	$(PQUANT_ROOT)/rtl/cit_fp32_add.sv \
	$(PQUANT_ROOT)/rtl/cit_recip.sv \
	$(PQUANT_ROOT)/rtl/cit_fifo.sv \
	$(PQUANT_ROOT)/rtl/cit_ram_1r1w.sv \
	$(PQUANT_ROOT)/rtl/cit_pquant.sv \
	$(PQUANT_ROOT)/rtl/checkers/cit_hs_checker.sv \
	$(PQUANT_ROOT)/rtl/checkers/cit_fifo_port_checker.sv \
	$(PQUANT_ROOT)/rtl/checkers/cit_fifo_checker.sv \
	$(PQUANT_ROOT)/rtl/checkers/cit_pquant_checker.sv \
	$(PQUANT_ROOT)/dv/unit/pquant/pquant_tb_top.sv

PQUANT_CPP := \
	$(PQUANT_ROOT)/dv/unit/pquant/pquant_tb.cpp \
	$(PQUANT_ROOT)/dv/model/cit_numerics.cpp

PQUANT_SIM := $(PQUANT_BUILD)/obj/Vpquant_tb_top

.PHONY: test-pquant
UNIT_TESTS += test-pquant

$(PQUANT_SIM): $(PQUANT_RTL) $(PQUANT_CPP) $(PQUANT_ROOT)/dv/model/cit_numerics.h
	mkdir -p $(PQUANT_BUILD)
	verilator --cc --exe --build -j 2 --assert \
	  --x-assign unique --x-initial unique \
	  -CFLAGS -O2 -CFLAGS -I$(PQUANT_ROOT)/dv/model -Wno-fatal \
	  --top-module pquant_tb_top -Mdir $(PQUANT_BUILD)/obj \
	  $(PQUANT_RTL) $(PQUANT_CPP) > $(PQUANT_BUILD)/build.log 2>&1 \
	  || (cat $(PQUANT_BUILD)/build.log; exit 1)

test-pquant: $(PQUANT_SIM)
	$(PQUANT_SIM) +verilator+rand+reset+2 +verilator+seed+7 | tee $(PQUANT_BUILD)/test.log
	@grep -q '^PASS' $(PQUANT_BUILD)/test.log
