FIFO_RAM_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
FIFO_RAM_ROOT := $(abspath $(FIFO_RAM_UNIT_DIR)/../../..)
BUILD ?= $(FIFO_RAM_ROOT)/build
FIFO_RAM_BUILD := $(abspath $(BUILD))/fifo_ram
FIFO_RAM_SEEDS ?= 1 2 3

FIFO_RAM_SOURCES := \
	$(FIFO_RAM_ROOT)/rtl/cit_ram_1r1w.sv \
	$(FIFO_RAM_ROOT)/rtl/cit_fifo.sv \
	$(FIFO_RAM_ROOT)/rtl/cit_fifo_ram.sv \
	$(FIFO_RAM_ROOT)/rtl/checkers/cit_hs_checker.sv \
	$(FIFO_RAM_ROOT)/rtl/checkers/cit_fifo_port_checker.sv \
	$(FIFO_RAM_ROOT)/rtl/checkers/cit_fifo_checker.sv \
	$(FIFO_RAM_ROOT)/rtl/checkers/cit_fifo_ram_checker.sv \
	$(FIFO_RAM_ROOT)/dv/unit/fifo_ram/cit_fifo_ram_tb.sv

FIFO_RAM_SIM := $(FIFO_RAM_BUILD)/obj/Vcit_fifo_ram_tb

.PHONY: test-fifo-ram
UNIT_TESTS += test-fifo-ram

$(FIFO_RAM_SIM): $(FIFO_RAM_SOURCES)
	mkdir -p $(FIFO_RAM_BUILD)
	verilator --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
	  --top-module cit_fifo_ram_tb -CFLAGS -O2 -j 2 --Mdir $(FIFO_RAM_BUILD)/obj \
	  $(FIFO_RAM_SOURCES) > $(FIFO_RAM_BUILD)/build.log 2>&1 \
	  || (cat $(FIFO_RAM_BUILD)/build.log; exit 1)

test-fifo-ram: $(FIFO_RAM_SIM)
	@set -e; for seed in $(FIFO_RAM_SEEDS); do \
	  $(FIFO_RAM_SIM) +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    | tee $(FIFO_RAM_BUILD)/test_$$seed.log; \
	  grep -q '^PASS' $(FIFO_RAM_BUILD)/test_$$seed.log; \
	done
