# FORMAL PROOFS
# The DMA tracker counts are package constants, so the proofs read a staged copy of cit_pkg with
# 4 read and 4 write trackers. A proof passes only when its log ends in PASS, so FAIL, ERROR and
# UNKNOWN all fail the target.
SBY          ?= sby
FORMAL_DIR   := $(BUILD)/formal
FORMAL_SRC   := $(FORMAL_DIR)/src
FORMAL_STAMP := $(FORMAL_SRC)/.staged

FORMAL_RTL := \
	rtl/cit_pkg.sv \
	rtl/cit_dma_pkg.sv \
	rtl/cit_fifo.sv \
	rtl/cit_ram_1r1w.sv \
	rtl/cit_fifo_ram.sv \
	rtl/cit_dma_freelist.sv \
	rtl/cit_dma_rd.sv \
	rtl/cit_dma_wr.sv \
	rtl/cit_gbuf_slots.sv

FORMAL_PKG_EDITS := \
	-e 's/DMA_RD_TRACKERS = 32;/DMA_RD_TRACKERS = 4;/' \
	-e 's/DMA_WR_TRACKERS = 16;/DMA_WR_TRACKERS = 4;/'

# PROOFS, EACH WITH ITS SBY FILE AND TASK
FORMAL_PROOFS := \
	fifo_depth2 \
	fifo_depth3 \
	fifo_depth4 \
	fifo_depth6 \
	fifo_ram_depth2 \
	fifo_ram_depth3 \
	fifo_ram_depth4 \
	fifo_ram_depth5 \
	fifo_ram_depth6 \
	dma_rd_safety \
	dma_rd_progress \
	dma_rd_drain \
	dma_rd_cover \
	dma_wr_safety \
	dma_wr_beats \
	dma_wr_cover \
	gbuf_slots_safety \
	gbuf_slots_cover

FORMAL_SBY_fifo_depth2       := fifo depth2
FORMAL_SBY_fifo_depth3       := fifo depth3
FORMAL_SBY_fifo_depth4       := fifo depth4
FORMAL_SBY_fifo_depth6       := fifo depth6
FORMAL_SBY_fifo_ram_depth2   := fifo ram_depth2
FORMAL_SBY_fifo_ram_depth3   := fifo ram_depth3
FORMAL_SBY_fifo_ram_depth4   := fifo ram_depth4
FORMAL_SBY_fifo_ram_depth5   := fifo ram_depth5
FORMAL_SBY_fifo_ram_depth6   := fifo ram_depth6
FORMAL_SBY_dma_rd_safety     := dma_rd safety
FORMAL_SBY_dma_rd_progress   := dma_rd progress
FORMAL_SBY_dma_rd_drain      := dma_rd drain
FORMAL_SBY_dma_rd_cover      := dma_rd cover
FORMAL_SBY_dma_wr_safety     := dma_wr safety
FORMAL_SBY_dma_wr_beats      := dma_wr beats
FORMAL_SBY_dma_wr_cover      := dma_wr cover
FORMAL_SBY_gbuf_slots_safety := gbuf_slots safety
FORMAL_SBY_gbuf_slots_cover  := gbuf_slots cover

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@echo "formal: $(words $(FORMAL_PROOFS) $(FORMAL_SAS_IN_FORMAL) $(FORMAL_GBUF_PROOFS)) proofs passed"

$(FORMAL_STAMP): $(FORMAL_RTL) $(wildcard dv/formal/*.sv dv/formal/*.sby)
	rm -rf $(FORMAL_SRC)
	mkdir -p $(FORMAL_SRC)
	cp $(FORMAL_RTL) dv/formal/*.sv dv/formal/*.sby $(FORMAL_SRC)/
	sed -i $(FORMAL_PKG_EDITS) $(FORMAL_SRC)/cit_pkg.sv
	grep -q 'DMA_RD_TRACKERS = 4;' $(FORMAL_SRC)/cit_pkg.sv
	grep -q 'DMA_WR_TRACKERS = 4;' $(FORMAL_SRC)/cit_pkg.sv
	touch $@

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%: $(FORMAL_STAMP)
	cd $(FORMAL_SRC) && $(SBY) -f -d ../$* $(word 1,$(FORMAL_SBY_$*)).sby $(word 2,$(FORMAL_SBY_$*))
	@grep -q 'DONE (PASS' $(FORMAL_DIR)/$*/logfile.txt

# FULL-SIZE WRITE PROOF
# The write safety proof at the package size of 16 trackers takes longer than the three minutes
# of a proof, so it reads an unedited copy of cit_pkg and is left out of make formal.
FORMAL_FULL_SRC   := $(FORMAL_DIR)/full_src
FORMAL_FULL_STAMP := $(FORMAL_FULL_SRC)/.staged

.PHONY: formal-dma_wr_full

$(FORMAL_FULL_STAMP): $(FORMAL_RTL) $(wildcard dv/formal/*.sv dv/formal/*.sby)
	rm -rf $(FORMAL_FULL_SRC)
	mkdir -p $(FORMAL_FULL_SRC)
	cp $(FORMAL_RTL) dv/formal/*.sv dv/formal/*.sby $(FORMAL_FULL_SRC)/
	grep -q 'DMA_WR_TRACKERS = 16;' $(FORMAL_FULL_SRC)/cit_pkg.sv
	touch $@

formal-dma_wr_full: $(FORMAL_FULL_STAMP)
	cd $(FORMAL_FULL_SRC) && $(SBY) -f -d ../dma_wr_full dma_wr.sby full
	@grep -q 'DONE (PASS' $(FORMAL_DIR)/dma_wr_full/logfile.txt

# SCHEDULER ORDER PROOF
# The scheduler proofs read their own staged copy of cit_pkg, cut to 2 DPUs, 2 row groups of 2
# rows (one per query half), 2 beats per operation and an FMCU latency of 2. The bound checker is
# read without its bind, which targets cit_sas.
FORMAL_SAS_SRC   := $(FORMAL_DIR)/sas_src
FORMAL_SAS_STAMP := $(FORMAL_SAS_SRC)/.staged

FORMAL_SAS_RTL := \
	rtl/cit_pkg.sv \
	rtl/cit_sas_pkg.sv \
	rtl/cit_fifo.sv \
	rtl/cit_sas_flow.sv \
	rtl/cit_sas_dispatch.sv \
	rtl/cit_sas_issue.sv \
	rtl/checkers/cit_sas_order_checker.sv

FORMAL_SAS_HARNESS := \
	dv/formal/cit_sas_formal.sv \
	dv/formal/cit_sas_issue_formal.sv \
	dv/formal/cit_sas_dispatch_formal.sv \
	dv/formal/sas.sby

FORMAL_SAS_PKG_EDITS := \
	-e 's/TILE_KEYS = 64;/TILE_KEYS = 2;/' \
	-e 's/BLOCK_ROWS = 128;/BLOCK_ROWS = 4;/' \
	-e 's/ROW_GROUP_ROWS = 8;/ROW_GROUP_ROWS = 2;/' \
	-e 's/NUM_DPUS = 8;/NUM_DPUS = 2;/' \
	-e 's/FMCU_LATENCY = 14;/FMCU_LATENCY = 2;/'

FORMAL_SAS_PROOFS := \
	sas_issue \
	sas_dispatch \
	sas_buffers \
	sas_cover

FORMAL_SAS_IN_FORMAL := \
	sas_issue \
	sas_dispatch \
	sas_buffers \
	sas_cover

FORMAL_SBY_sas_issue    := sas issue
FORMAL_SBY_sas_dispatch := sas dispatch
FORMAL_SBY_sas_buffers  := sas buffers
FORMAL_SBY_sas_cover    := sas cover

.PHONY: $(addprefix formal-,$(FORMAL_SAS_PROOFS))

formal: $(addprefix formal-,$(FORMAL_SAS_IN_FORMAL))

$(FORMAL_SAS_STAMP): $(FORMAL_SAS_RTL) $(FORMAL_SAS_HARNESS)
	rm -rf $(FORMAL_SAS_SRC)
	mkdir -p $(FORMAL_SAS_SRC)
	cp $(FORMAL_SAS_RTL) $(FORMAL_SAS_HARNESS) $(FORMAL_SAS_SRC)/
	sed -i $(FORMAL_SAS_PKG_EDITS) $(FORMAL_SAS_SRC)/cit_pkg.sv
	sed -i '/^bind cit_sas /,/^);/d' $(FORMAL_SAS_SRC)/cit_sas_order_checker.sv
	test $$(grep -cE 'BLOCK_ROWS = 4;|(TILE_KEYS|ROW_GROUP_ROWS|NUM_DPUS|FMCU_LATENCY) = 2;' \
	  $(FORMAL_SAS_SRC)/cit_pkg.sv) -eq 5
	! grep -q '^bind' $(FORMAL_SAS_SRC)/cit_sas_order_checker.sv
	touch $@

$(addprefix formal-,$(FORMAL_SAS_PROOFS)): formal-%: $(FORMAL_SAS_STAMP)
	cd $(FORMAL_SAS_SRC) && $(SBY) -f -d ../$* $(word 1,$(FORMAL_SBY_$*)).sby $(word 2,$(FORMAL_SBY_$*))
	@grep -q 'DONE (PASS' $(FORMAL_DIR)/$*/logfile.txt

# CROSSBAR WAIT PROOF
# The crossbar proof reads its own staged copy of cit_pkg, cut to 2 banks of 2 words of 4 bits with
# the four cores kept. The wait bounds of the write heads depend on the clients, not on the bank
# count or the word width.
FORMAL_GBUF_SRC   := $(FORMAL_DIR)/gbuf_src
FORMAL_GBUF_STAMP := $(FORMAL_GBUF_SRC)/.staged

FORMAL_GBUF_FILES := \
	rtl/cit_pkg.sv \
	rtl/cit_gbuf_xbar.sv \
	dv/formal/cit_gbuf_xbar_formal.sv \
	dv/formal/gbuf_xbar.sby

FORMAL_GBUF_PKG_EDITS := \
	-e 's/GBUF_WORD_W = 256;/GBUF_WORD_W = 4;/' \
	-e 's/GBUF_BANKS = 16;/GBUF_BANKS = 2;/' \
	-e 's/GBUF_BANK_WORDS = 1024;/GBUF_BANK_WORDS = 2;/'

FORMAL_GBUF_PROOFS := \
	gbuf_xbar_wait \
	gbuf_xbar_cover

FORMAL_SBY_gbuf_xbar_wait  := gbuf_xbar wait
FORMAL_SBY_gbuf_xbar_cover := gbuf_xbar cover

.PHONY: $(addprefix formal-,$(FORMAL_GBUF_PROOFS))

formal: $(addprefix formal-,$(FORMAL_GBUF_PROOFS))

$(FORMAL_GBUF_STAMP): $(FORMAL_GBUF_FILES)
	rm -rf $(FORMAL_GBUF_SRC)
	mkdir -p $(FORMAL_GBUF_SRC)
	cp $(FORMAL_GBUF_FILES) $(FORMAL_GBUF_SRC)/
	sed -i $(FORMAL_GBUF_PKG_EDITS) $(FORMAL_GBUF_SRC)/cit_pkg.sv
	test $$(grep -cE 'GBUF_WORD_W = 4;|GBUF_BANKS = 2;|GBUF_BANK_WORDS = 2;' \
	  $(FORMAL_GBUF_SRC)/cit_pkg.sv) -eq 3
	touch $@

$(addprefix formal-,$(FORMAL_GBUF_PROOFS)): formal-%: $(FORMAL_GBUF_STAMP)
	cd $(FORMAL_GBUF_SRC) && $(SBY) -f -d ../$* $(word 1,$(FORMAL_SBY_$*)).sby $(word 2,$(FORMAL_SBY_$*))
	@grep -q 'DONE (PASS' $(FORMAL_DIR)/$*/logfile.txt
