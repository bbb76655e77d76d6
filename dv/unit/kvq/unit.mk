KVQ_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
KVQ_ROOT := $(abspath $(KVQ_UNIT_DIR)/../../..)
BUILD ?= $(KVQ_ROOT)/build
KVQ_BUILD := $(abspath $(BUILD))/kvq

KVQ_RTL := \
	$(KVQ_ROOT)/rtl/cit_pkg.sv \
	$(KVQ_ROOT)/rtl/cit_fp_pkg.sv \
	$(KVQ_ROOT)/rtl/cit_tables_pkg.sv \
	$(KVQ_ROOT)/rtl/cit_fp32_mul.sv \
	$(KVQ_ROOT)/rtl/cit_fp32_add.sv \
	$(KVQ_ROOT)/rtl/cit_recip.sv \
	$(KVQ_ROOT)/rtl/cit_ram_1r1w.sv \
	$(KVQ_ROOT)/rtl/cit_fifo.sv \
	$(KVQ_ROOT)/rtl/cit_fifo_ram.sv \
	$(KVQ_ROOT)/rtl/cit_kvq_pkg.sv \
	$(filter-out %/cit_kvq_pkg.sv,$(wildcard $(KVQ_ROOT)/rtl/cit_kvq*.sv)) \
	$(KVQ_ROOT)/rtl/checkers/cit_hs_checker.sv \
	$(KVQ_ROOT)/rtl/checkers/cit_fifo_port_checker.sv \
	$(KVQ_ROOT)/rtl/checkers/cit_fifo_checker.sv \
	$(KVQ_ROOT)/rtl/checkers/cit_fifo_ram_checker.sv \
	$(KVQ_ROOT)/rtl/checkers/cit_kvq_checker.sv \
	$(KVQ_ROOT)/rtl/checkers/cit_kvq_land_checker.sv \
	$(KVQ_ROOT)/rtl/checkers/cit_kvq_match_checker.sv \
	$(KVQ_ROOT)/rtl/checkers/cit_kvq_rotate_checker.sv

# The quantizer joined to the global buffer, for the streams with four cores copying slots
KVQ_GBUF_RTL := \
	$(KVQ_RTL) \
	$(KVQ_ROOT)/rtl/cit_ram_sp.sv \
	$(KVQ_ROOT)/rtl/cit_gbuf_bank.sv \
	$(KVQ_ROOT)/rtl/cit_gbuf_xbar.sv \
	$(KVQ_ROOT)/rtl/cit_gbuf_slots.sv \
	$(KVQ_ROOT)/rtl/cit_gbuf.sv \
	$(KVQ_ROOT)/rtl/checkers/cit_gbuf_checker.sv \
	$(KVQ_ROOT)/dv/unit/kvq/cit_kvq_gbuf_tb.sv
KVQ_GBUF_SIM := $(KVQ_BUILD)/obj_gbuf/Vcit_kvq_gbuf_tb

KVQ_CPP := \
	$(KVQ_ROOT)/dv/unit/kvq/kvq_tb.cpp \
	$(KVQ_ROOT)/dv/model/cit_numerics.cpp

# The global buffer read latency is checked at the shipped value and the two above it.
KVQ_LATENCIES := 4 5 6
KVQ_SIMS := $(foreach latency,$(KVQ_LATENCIES),$(KVQ_BUILD)/obj_$(latency)/Vcit_kvq)
KVQ_VERILATOR = verilator --cc --exe --build -j 2 --assert \
	  --x-assign unique --x-initial unique \
	  -CFLAGS -O2 -CFLAGS -I$(KVQ_ROOT)/dv/model -CFLAGS -std=c++17 -Wno-fatal \
	  --top-module cit_kvq

.PHONY: test-kvq
UNIT_TESTS += test-kvq

$(KVQ_BUILD)/obj_%/Vcit_kvq: $(KVQ_RTL) $(KVQ_CPP) $(KVQ_ROOT)/dv/model/cit_numerics.h
	mkdir -p $(KVQ_BUILD)
	$(KVQ_VERILATOR) -GREAD_LATENCY=$* -CFLAGS -DKVQ_READ_LATENCY=$* -Mdir $(KVQ_BUILD)/obj_$* \
	  $(KVQ_RTL) $(KVQ_CPP) > $(KVQ_BUILD)/build_$*.log 2>&1 \
	  || (cat $(KVQ_BUILD)/build_$*.log; exit 1)

$(KVQ_GBUF_SIM): $(KVQ_GBUF_RTL) $(KVQ_CPP) $(KVQ_ROOT)/dv/model/cit_numerics.h
	mkdir -p $(KVQ_BUILD)
	$(subst --top-module cit_kvq,--top-module cit_kvq_gbuf_tb,$(KVQ_VERILATOR)) \
	  -CFLAGS -DKVQ_WITH_GBUF -CFLAGS -DKVQ_READ_LATENCY=5 -Mdir $(KVQ_BUILD)/obj_gbuf \
	  $(KVQ_GBUF_RTL) $(KVQ_CPP) > $(KVQ_BUILD)/build_gbuf.log 2>&1 \
	  || (cat $(KVQ_BUILD)/build_gbuf.log; exit 1)

test-kvq: $(KVQ_SIMS) $(KVQ_GBUF_SIM)
	for latency in $(KVQ_LATENCIES); do \
	  $(KVQ_BUILD)/obj_$$latency/Vcit_kvq +verilator+rand+reset+2 +verilator+seed+3 \
	    | tee $(KVQ_BUILD)/test_$$latency.log; \
	  grep -q '^PASS' $(KVQ_BUILD)/test_$$latency.log || exit 1; \
	done
	$(KVQ_GBUF_SIM) +verilator+rand+reset+2 +verilator+seed+3 | tee $(KVQ_BUILD)/test_gbuf.log
	grep -q '^PASS' $(KVQ_BUILD)/test_gbuf.log
