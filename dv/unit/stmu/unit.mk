STMU_UNIT_DIR := dv/unit/stmu
STMU_BUILD    := $(BUILD)/stmu
STMU_SOURCES  := rtl/cit_pkg.sv rtl/cit_stmu_pkg.sv rtl/cit_fifo.sv rtl/cit_ram_1r1w.sv \
                 rtl/cit_fifo_ram.sv rtl/cit_gbuf_slots.sv \
                 rtl/cit_stmu_trav.sv rtl/cit_stmu_wtrav.sv rtl/cit_stmu_resid.sv \
                 rtl/cit_stmu_agen.sv rtl/cit_stmu_issue.sv rtl/cit_stmu_post.sv rtl/cit_stmu.sv \
                 rtl/checkers/cit_hs_checker.sv rtl/checkers/cit_fifo_port_checker.sv \
                 rtl/checkers/cit_fifo_checker.sv rtl/checkers/cit_fifo_ram_checker.sv \
                 rtl/checkers/cit_stmu_checker.sv \
                 $(STMU_UNIT_DIR)/cit_stmu_tb_top.sv
STMU_SEEDS    ?= 1 2
# One case by name, for example timed_16x32x32, which runs only when named
STMU_CASE     ?=

.PHONY: test-stmu

test-stmu: $(STMU_BUILD)/Vcit_stmu_tb_top
	@set -e; for seed in $(STMU_SEEDS); do \
	  $(STMU_BUILD)/Vcit_stmu_tb_top +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    $(if $(STMU_CASE),+case=$(STMU_CASE)); \
	done

$(STMU_BUILD)/Vcit_stmu_tb_top: $(STMU_SOURCES) $(STMU_UNIT_DIR)/tb_stmu.cpp $(STMU_UNIT_DIR)/unit.mk
	@mkdir -p $(STMU_BUILD)
	$(VERILATOR) --cc --exe --build -j $(JOBS) --top-module cit_stmu_tb_top --Mdir $(STMU_BUILD)/obj \
	  -o ../Vcit_stmu_tb_top --assert --x-assign unique --x-initial unique -Wno-fatal \
	  -CFLAGS -O2 -CFLAGS -std=c++17 $(STMU_SOURCES) $(abspath $(STMU_UNIT_DIR)/tb_stmu.cpp)

UNIT_TESTS += test-stmu
