DMA_UNIT_DIR := dv/unit/dma
DMA_BUILD    := $(BUILD)/dma
DMA_SOURCES  := rtl/cit_pkg.sv rtl/cit_dma_pkg.sv rtl/cit_fifo.sv rtl/cit_dma_freelist.sv \
                rtl/cit_dma_agen.sv rtl/cit_dma_rd.sv rtl/cit_dma_wr.sv rtl/cit_dma.sv \
                rtl/checkers/cit_hs_checker.sv rtl/checkers/cit_fifo_port_checker.sv \
                rtl/checkers/cit_fifo_checker.sv rtl/checkers/cit_dma_checker.sv \
                rtl/checkers/cit_dma_rd_checker.sv rtl/checkers/cit_dma_wr_checker.sv
DMA_SEEDS    ?= 1 2 3

.PHONY: test-dma

test-dma: $(DMA_BUILD)/Vcit_dma
	@set -e; for seed in $(DMA_SEEDS); do \
	  $(DMA_BUILD)/Vcit_dma +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed; \
	done

$(DMA_BUILD)/Vcit_dma: $(DMA_SOURCES) $(DMA_UNIT_DIR)/tb_dma.cpp $(DMA_UNIT_DIR)/unit.mk
	@mkdir -p $(DMA_BUILD)
	$(VERILATOR) --cc --exe --build -j $(JOBS) --top-module cit_dma --Mdir $(DMA_BUILD)/obj \
	  -o ../Vcit_dma --assert --x-assign unique --x-initial unique \
	  -CFLAGS -O2 -CFLAGS -std=c++17 $(DMA_SOURCES) $(abspath $(DMA_UNIT_DIR)/tb_dma.cpp)

UNIT_TESTS += test-dma
