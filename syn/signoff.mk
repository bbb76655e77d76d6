# LAYOUT
# Each run is UNIT@BUILD, or UNIT@BUILD@PARENT for a part that is laid out in place of a
# unit past 40,000 cells (Implementation, Layout). A part runs in both builds only if it has
# a build option of its own. A part past 40,000 cells runs at a reduced size, set by its
# parameters in PNR_PARAMS_<part>, and the table names them. The glue of a unit around its
# parts is not laid out. cit_kvq_land and cit_kvq_rotate are listed but wait for their move
# onto register files.
PNR_RUNS ?= \
  cit_dma@default \
  cit_cmd_ring@default@cit_cmd \
  cit_cmd_ring@minimal@cit_cmd \
  cit_cmd_regs@default@cit_cmd \
  cit_cmd_regs@minimal@cit_cmd \
  cit_cmd_track@default@cit_cmd \
  cit_cmd_abort@default@cit_cmd \
  cit_stmu_agen@default@cit_stmu \
  cit_stmu_trav@default@cit_stmu \
  cit_stmu_issue@default@cit_stmu \
  cit_stmu_wtrav@default@cit_stmu \
  cit_stmu_post@default@cit_stmu \
  cit_stmu_resid@default@cit_stmu \
  cit_fifo_ram@default@cit_stmu \
  cit_gbuf_bank@default@cit_gbuf \
  cit_gbuf_slots@default@cit_gbuf \
  cit_gbuf@default \
  cit_kvq_match@default@cit_kvq \
  cit_kvq_lane@default@cit_kvq \
  cit_kvq_pack@default@cit_kvq \
  cit_kvq_read@default@cit_kvq \
  cit_kvq_vscale@default@cit_kvq \
  cit_kvq_write@default@cit_kvq \
  cit_kvq_land@default@cit_kvq \
  cit_kvq_rotate@default@cit_kvq \
  cit_sas_intake@default@cit_sas \
  cit_sas_issue@default@cit_sas \
  cit_sas_dispatch@default@cit_sas \
  cit_sas_flow@default@cit_sas \
  cit_sas_kvbuf@default@cit_sas \
  cit_sas_qbuf@default@cit_sas \
  cit_fmcu_dpu@default@cit_fmcu \
  cit_fp32_add@default@cit_fmcu_dpu \
  cit_rfu_rfe@default@cit_rfu \
  cit_rfu_rfe@minimal@cit_rfu \
  cit_rfu_rowsum@default@cit_rfu \
  cit_rfu_rescale@default@cit_rfu \
  cit_rfu_rescale@minimal@cit_rfu \
  cit_pair_bank@default@cit_rfu \
  cit_fp32_mul@default@cit_pquant \
  cit_recip@default@cit_pquant \
  cit_post_recip@default@cit_post \
  cit_post_scale@default@cit_post \
  cit_post_out@default@cit_post \
  cit_post_quant@default@cit_post \
  cit_post_walk@default@cit_post

# REDUCED SIZES
# The lanes of cit_kvq_lane are identical, and 16 of them are past 40,000 cells, so the
# part is laid out with 4.
PNR_PARAMS_cit_kvq_lane = LANE_COUNT 4 META_W 31

# The four core queues of cit_stmu_post take it to 44,591 cells at their depth of 48. At 12
# it is 32,754 cells, with the pending queue, the hand-over and the job table unchanged.
PNR_PARAMS_cit_stmu_post = QUEUE_DEPTH 12

# Eight lanes of each of the four scale groups, one adder tree part each, keep the whole
# dequantization path of cit_fmcu_dpu (92,569 cells at 32 lanes a group). At this size it is
# still 56,643 cells, most of them in the dequantization of the four groups, which has no
# size of its own.
PNR_PARAMS_cit_fmcu_dpu = GROUP_LANES 8

# cit_rfu_rowsum is 45,207 cells with its 16-key chunk tree. A 4-key tree keeps its chunk
# pair, row half and row-sum update stages, in 18,428 cells.
PNR_PARAMS_cit_rfu_rowsum = CHUNK_KEYS 4

# cit_post_scale is 59,663 cells with eight rows, most of them in its reciprocal and in the
# max-abs registers of each row. Two rows keep the pass sequence and the scale tables, in
# 29,058 cells and the inverse table's macro.
PNR_PARAMS_cit_post_scale = ROWS 2

# The quantizer's parts at the depths that cit_kvq gives them. cit_post_out takes the queue
# depth of the default build (10), which holds the minimal build's 6.
PNR_PARAMS_cit_kvq_match = DATA_DEPTH 72 SCALE_DEPTH 44
PNR_PARAMS_cit_kvq_read  = DATA_DEPTH 72
PNR_PARAMS_cit_kvq_pack  = DEPTH 16
PNR_PARAMS_cit_post_out  = DEPTH 10

# cit_sas_kvbuf is 92,165 cells and has no size parameter, so it is listed but not yet
# laid out.

# The pending queue of cit_stmu_post on its register-file macros. cit_pair_bank keeps its
# defaults, the shape of the score banks of cit_rfu, which cit_post shares.
PNR_PARAMS_cit_fifo_ram = WIDTH 286 DEPTH 32 FLOP_MAX_BITS 0

PNR_UNITS   = $(sort $(foreach run,$(PNR_RUNS),$(firstword $(subst @, ,$(run)))))
PNR_SIZES   = $(foreach unit,$(PNR_UNITS),$(if $(PNR_PARAMS_$(unit)),--size "$(unit)=$(PNR_PARAMS_$(unit))"))
PNR_TABLE   = $(PYTHON) $(SYN_DIR)/pnr_table.py --work $(abspath $(BUILD))/syn $(PNR_SIZES)
PNR_ONE     = $(filter command line,$(origin UNIT))
PNR_RUN_ONE = $(or $(filter $(UNIT)@$(SYN_BUILD) $(UNIT)@$(SYN_BUILD)@%,$(PNR_RUNS)),$(UNIT)@$(SYN_BUILD))

# A build option reaches a unit as its own HAS_* parameter, which the minimal build sets to 0.
SYN_UNIT_OPTIONS = $(shell sed -n 's/^ *parameter bit \(HAS_[A-Z0-9]*\).*/\1/p' rtl/$(UNIT).sv)
SYN_UNIT_PARAMS  = $(foreach option,$(SYN_UNIT_OPTIONS),$(option) $(if $(filter minimal,$(SYN_BUILD)),0,1))

ifneq ($(UNIT),cit_top)
gate-netlist: SYN_PARAMS = $(SYN_UNIT_PARAMS)
pnr-unit: SYN_PARAMS = $(SYN_UNIT_PARAMS) $(PNR_PARAMS_$(UNIT))
endif

.PHONY: pnr pnr-unit pnr-all pnr-table

ifneq ($(PNR_ONE),)
pnr: pnr-unit
	$(PNR_TABLE) $(PNR_RUN_ONE)
else
pnr: pnr-all
endif

# Every run is attempted, and the table then fails on any run that did not pass.
pnr-all:
	-@for run in $(PNR_RUNS); do \
	  unit=$${run%%@*}; rest=$${run#*@}; build=$${rest%%@*}; \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit SYN_BUILD=$$build || echo "$$run: layout stopped"; \
	done
	$(PNR_TABLE) $(PNR_RUNS)

pnr-table:
	$(PNR_TABLE) $(if $(PNR_ONE),$(PNR_RUN_ONE),$(PNR_RUNS))

# The detailed route runs as a step of its own, so that it can be given fewer threads than
# the rest (PNR_ROUTE_CORES). Two threads did not lower the 8 to 9 GB that the router of
# cit_dma holds, so every unit routes with SYN_CORES threads unless told otherwise.
PNR_ROUTE_CORES ?= $(SYN_CORES)

pnr-unit:
	@mkdir -p $(SYN_WORK)
	$(SYN_FLOW) grt
	$(SYN_FLOW) NUM_CORES=$(PNR_ROUTE_CORES) route
	$(SYN_FLOW) finish
	$(call SYN_REPORT,final) > $(SYN_WORK)/pnr_timing.log 2>&1
	@grep '^SUMMARY' $(SYN_WORK)/pnr_timing.log | sed 's/^SUMMARY /$(UNIT) pnr: /' | tee $(SYN_WORK)/pnr_summary.txt

# GATE LEVEL
# cit_top is simulated with one unit replaced by its synthesized netlist and the rest as RTL.
# The whole block does not synthesize on the machines we have (Implementation, Whole block).
GATE_UNITS   ?= cit_dma cit_pquant cit_post cit_fp32_mul cit_recip cit_rfu cit_rfu_rfe cit_sas cit_cmd cit_stmu \
                cit_kvq cit_gbuf cit_fmcu cit_fmcu_dpu
GATE_TEST    ?= smoke
GATE_WORK     = $(abspath $(BUILD))/gate/$(UNIT)_$(SYN_BUILD)

# A unit with replicated parts (Implementation, Whole block) is too large to simulate flat, so it
# is taken from its part netlist with those parts left as RTL, and each part is then simulated at
# gate level as a unit of its own. The parts themselves have no parts, so their part netlists are
# the same as a flat run and are used as they are.
GATE_PART_UNITS ?= cit_rfu cit_rfu_rfe cit_post cit_fp32_mul cit_recip cit_fmcu cit_fmcu_dpu cit_kvq
GATE_FROM_PART   = $(filter $(UNIT),$(GATE_PART_UNITS))
GATE_SUBPARTS    = $(if $(GATE_FROM_PART),$(SYN_PARTS_$(UNIT)))
GATE_PART_SYNTH  = $(patsubst %/linked.v,%/netlist.v,$(call syn_netlist,$(UNIT)))
GATE_SYNTH    = $(if $(GATE_FROM_PART),$(GATE_PART_SYNTH),$(SYN_WORK)/results/asap7/$(UNIT)/base/1_2_yosys.v)
GATE_NETLIST  = $(GATE_WORK)/$(UNIT)_gate.v
GATE_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v $(SYN_DIR)/fakeram_models.v
# Verilator does not order the platform's primitive flops against flops written as always blocks
# (the RTL, the macro models), so data can cross two flops on one edge. gate-test replaces every
# sequential cell with a clocked model from dv/gate. Icarus simulates the platform's models
# correctly, so gate-reset keeps them.
GATE_SEQ_CELLS  = $(filter %_SEQ_RVT_TT_220101.v,$(GATE_CELLS))
GATE_TEST_CELLS = $(filter-out $(GATE_SEQ_CELLS),$(GATE_CELLS)) dv/gate/cit_gate_seq.v
GATE_DEFINES_default = -DCIT_HAS_STA=1 -DCIT_HAS_SKIP=1 -DCIT_HAS_INT8OUT=1
GATE_DEFINES_minimal = -DCIT_HAS_STA=0 -DCIT_HAS_SKIP=0 -DCIT_HAS_INT8OUT=0
GATE_RTL      = $(filter-out %/$(UNIT).sv,$(abspath $(filter %.sv,$(shell cat $(SYN_FLIST)))))
GATE_CHECKERS = $(filter-out $(abspath $(shell grep -l '^bind $(UNIT) ' rtl/checkers/*.sv)),\
                  $(abspath $(shell cat $(CHECKERS))))
GATE_TOP_PARAMS = $(filter -G%,$(shell cat $(SYN_FLIST)))
GATE_PARAM_TEXT = $(foreach option,$(SYN_UNIT_OPTIONS),  parameter $(option) = $(if $(filter minimal,$(SYN_BUILD)),0,1);)
GATE_PARAM_AWK  = '/^module $(UNIT)\(/ { header = 1 } { print } header && /\);$$/ { print "$(GATE_PARAM_TEXT)"; header = 0 }'
GATE_RTL_SCRIPT = read_slang --top cit_top -f $(SYN_FLIST) --blackboxed-module $(UNIT) --keep-hierarchy; \
                  hierarchy -top cit_top; proc; opt_clean; bwmuxmap; write_verilog -noattr $(GATE_WORK)/cit_top_rtl.v

.PHONY: gate gate-netlist gate-test gate-reset

ifneq ($(PNR_ONE),)
gate:
	@status=0; \
	$(MAKE) --no-print-directory gate-test UNIT=$(UNIT) SYN_BUILD=$(SYN_BUILD) || status=1; \
	$(MAKE) --no-print-directory gate-reset UNIT=$(UNIT) SYN_BUILD=$(SYN_BUILD) || status=1; \
	exit $$status
else
gate:
	@status=0; for unit in $(GATE_UNITS); do \
	  $(MAKE) --no-print-directory gate UNIT=$$unit SYN_BUILD=$(SYN_BUILD) || status=1; \
	done; exit $$status
endif

# The netlist has no parameters, but the RTL around it still sets the unit's build options,
# so each is declared with the value the netlist was synthesized with. Yosys lists the local
# parameters of a part left as RTL on its instance as well, which Verilator refuses, so only
# the build options are kept there.
GATE_SUBPART_AWK = '/^  [A-Za-z_0-9]+ \#\($$/ { head = $$0; sub(/ \#\($$/, "", head); count = 0; skip = 1; next } \
  skip && /^  \) / { if (count) { print head " \#("; for (i = 1; i <= count; i++) print kept[i] (i < count ? "," : ""); print } \
  else { sub(/^  \)/, head); print } skip = 0; next } \
  skip { if ($$0 ~ /^    \.HAS_/) { line = $$0; sub(/,$$/, "", line); kept[++count] = line } next } 1'

gate-netlist:
	@mkdir -p $(SYN_WORK) $(GATE_WORK)
	test -f $(GATE_SYNTH) || $(if $(GATE_FROM_PART),$(MAKE) --no-print-directory $(GATE_SYNTH),($(SYN_FLOW) synth))
	awk $(GATE_SUBPART_AWK) $(GATE_SYNTH) | awk $(GATE_PARAM_AWK) > $(GATE_NETLIST)
	@echo "$(UNIT): $$(grep -c '_ASAP7_75t_R ' $(GATE_NETLIST)) cells and $$(grep -c '^  fake' $(GATE_NETLIST)) macros in $(GATE_NETLIST)$(if $(GATE_SUBPARTS), with $(GATE_SUBPARTS) as RTL)"

# Top-level test through the C++ harness. The cell models carry a timescale and the RTL none.
gate-test: gate-netlist
	$(call top_verilate,$(GATE_WORK)/obj,$(GATE_TOP_PARAMS) $(GATE_RTL) $(GATE_CHECKERS) $(TOP_MONITOR),\
	  $(GATE_DEFINES_$(SYN_BUILD)),--timescale 1ns/1ps -Wno-SPECIFYIGN $(GATE_NETLIST) $(GATE_TEST_CELLS))
	$(call top_run,$(GATE_WORK)/obj/Vcit_top,$(GATE_TEST),$(GATE_WORK)/logs)

# Reset from an all-X start in Icarus. Icarus does not read the RTL, so Yosys writes the rest
# of cit_top as plain Verilog with the unit left as a black box. write_verilog keeps bit-wise
# muxes as cell instances that Icarus does not know, so bwmuxmap turns them into gates first.
# Yosys lists every local parameter on a black box instance, and the netlist has none, so
# they are removed.
# The parts left as RTL inside a part netlist are written alone and flattened, under a name of
# their own, so that they cannot meet a module of the same name in the rest of cit_top.
GATE_SUBPART_SCRIPT = read_slang --top $(1) $(foreach option,$(SYN_OPTIONS_$(1)),-G $(option)=$(call syn_option,$(option:CIT_%=%),$(SYN_BUILD))) \
                  -f $(SYN_FLIST); hierarchy -top $(1); proc; flatten; opt_clean; bwmuxmap; rename $(1) $(1)_rtl; \
                  write_verilog -noattr $(GATE_WORK)/$(1)_rtl.v
GATE_RESET_NETLIST = $(if $(GATE_SUBPARTS),$(GATE_WORK)/$(UNIT)_gate_reset.v,$(GATE_NETLIST))

gate-reset: gate-netlist
	$(YOSYS) -q -l $(GATE_WORK)/rtl.log -p '$(GATE_RTL_SCRIPT)'
	sed -i '/^  $(UNIT) #($$/,/^  ) /{/^  ) /!d;s/^  ) /  $(UNIT) /}' $(GATE_WORK)/cit_top_rtl.v
	$(foreach part,$(GATE_SUBPARTS),$(YOSYS) -q -l $(GATE_WORK)/$(part)_rtl.log -p '$(call GATE_SUBPART_SCRIPT,$(part))' && ) true
	$(if $(GATE_SUBPARTS),awk '/^  [A-Za-z_0-9]+ #\($$/ { sub(/ #\($$/, ""); name = $$0; skip = 1; next } \
	  skip && /^  \) / { sub(/^  \)/, name); skip = 0 } !skip' $(GATE_NETLIST) | \
	  sed $(foreach part,$(GATE_SUBPARTS),-e 's/^  $(part) /  $(part)_rtl /') > $(GATE_RESET_NETLIST))
	$(IVERILOG) -g2012 -o $(GATE_WORK)/reset.vvp -s cit_gate_reset_tb dv/gate/cit_gate_reset_tb.sv \
	  $(GATE_WORK)/cit_top_rtl.v $(GATE_RESET_NETLIST) $(foreach part,$(GATE_SUBPARTS),$(GATE_WORK)/$(part)_rtl.v) \
	  $(GATE_CELLS) > $(GATE_WORK)/reset_build.log 2>&1 \
	  || (tail -20 $(GATE_WORK)/reset_build.log; exit 1)
	$(VVP) -n $(GATE_WORK)/reset.vvp | tee $(GATE_WORK)/reset.log | grep -E '^(PASS|FAIL|X )'
	@grep -q '^PASS' $(GATE_WORK)/reset.log
