KVQROT_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
KVQROT_ROOT := $(abspath $(KVQROT_UNIT_DIR)/../../..)
BUILD ?= $(KVQROT_ROOT)/build
KVQROT_BUILD := $(abspath $(BUILD))/kvqrot

KVQROT_RTL := \
	$(KVQROT_ROOT)/rtl/cit_pkg.sv \
	$(KVQROT_ROOT)/rtl/cit_kvq_pkg.sv \
	$(KVQROT_ROOT)/rtl/cit_ram_1r1w.sv \
	$(KVQROT_ROOT)/rtl/cit_kvq_rotate.sv \
	$(KVQROT_ROOT)/rtl/cit_kvq_rotate_cross.sv \
	$(KVQROT_ROOT)/rtl/cit_kvq_rotate_round.sv \
	$(KVQROT_ROOT)/rtl/checkers/cit_kvq_rotate_checker.sv \
	$(KVQROT_ROOT)/dv/unit/kvqrot/kvqrot_tb_top.sv

KVQROT_CPP := \
	$(KVQROT_ROOT)/dv/unit/kvqrot/kvqrot_tb.cpp \
	$(KVQROT_ROOT)/dv/model/cit_numerics.cpp

KVQROT_SIM := $(KVQROT_BUILD)/obj/Vkvqrot_tb_top

.PHONY: test-kvqrot
UNIT_TESTS += test-kvqrot

$(KVQROT_SIM): $(KVQROT_RTL) $(KVQROT_CPP) $(KVQROT_ROOT)/dv/model/cit_numerics.h
	mkdir -p $(KVQROT_BUILD)
	verilator --cc --exe --build -j 2 --assert \
	  --x-assign unique --x-initial unique \
	  -CFLAGS -O2 -CFLAGS -I$(KVQROT_ROOT)/dv/model -CFLAGS -std=c++17 -Wno-fatal \
	  --top-module kvqrot_tb_top -Mdir $(KVQROT_BUILD)/obj \
	  $(KVQROT_RTL) $(KVQROT_CPP) > $(KVQROT_BUILD)/build.log 2>&1 \
	  || (cat $(KVQROT_BUILD)/build.log; exit 1)

test-kvqrot: $(KVQROT_SIM)
	$(KVQROT_SIM) +verilator+rand+reset+2 +verilator+seed+5 | tee $(KVQROT_BUILD)/test.log
	grep -q '^PASS' $(KVQROT_BUILD)/test.log
