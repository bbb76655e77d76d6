# SYNTHESIS AND LAYOUT
FLOW_HOME  ?= /opt/orfs/flow
IVERILOG   ?= iverilog
VVP        ?= vvp
UNIT       ?= cit_top
SYN_BUILD  ?= default
SYN_CORES  ?= 2

SYN_DIR    := $(CURDIR)/syn

# The flow stops on any inferred memory above SYNTH_MEMORY_MAX_BITS, to catch a RAM that
# should have been a macro. Every RAM here sits behind a wrapper, so what Yosys still infers
# is a FIFO or a small store kept as flops, and the flow's default of 4,096 is kept.
SYN_MEMORY_MAX_BITS ?= 4096
SYN_FLIST   = $(FLIST_$(SYN_BUILD))
SYN_WORK    = $(abspath $(BUILD))/syn/$(UNIT)_$(SYN_BUILD)

# Every package and the unit's own file join the list, because slang reads the
# sources as one set and ignores what the top does not reach.
SYN_SOURCES = $(sort $(abspath $(filter %.sv,$(shell cat $(SYN_FLIST))) \
                $(wildcard rtl/*_pkg.sv) $(wildcard rtl/$(UNIT).sv)))
SYN_PARAMS  = $(if $(filter cit_top,$(UNIT)),$(subst =, ,$(patsubst -G%,%,$(filter -G%,$(shell cat $(SYN_FLIST))))))

SYN_FLOW = cd $(SYN_WORK) && env -u MAKEFLAGS -u MFLAGS $(MAKE) --no-print-directory \
  -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_DIR)/config.mk \
  WORK_HOME=$(SYN_WORK) \
  FLOW_HOME=$(FLOW_HOME) \
  SYN_DIR=$(SYN_DIR) \
  RTL_DIR=$(CURDIR)/rtl \
  DESIGN_NAME=$(UNIT) \
  VERILOG_FILES="$(SYN_SOURCES)" \
  VERILOG_TOP_PARAMS="$(SYN_PARAMS)" \
  NUM_CORES=$(SYN_CORES) \
  SYNTH_MEMORY_MAX_BITS=$(SYN_MEMORY_MAX_BITS) \
  $(if $(CORE_UTILIZATION),CORE_UTILIZATION=$(CORE_UTILIZATION)) \
  $(if $(SYNTH_HIERARCHICAL),SYNTH_HIERARCHICAL=$(SYNTH_HIERARCHICAL))

SYN_REPORT = $(SYN_FLOW) run RUN_SCRIPT=$(SYN_DIR)/report.tcl RUN_LOG_NAME_STEM=report_$(1) REPORT_STAGE=$(1)

# HIERARCHICAL SYNTHESIS
# cit_top, cit_core and cit_fmcu are too large for one Yosys process. Each part below is
# synthesized alone with the parts under it as black boxes, and the netlists are linked and
# timed whole in OpenSTA. A part whose build options reach it is synthesized once per build,
# every other part once for both. The replicated FP32 multipliers, reciprocals and exponent
# units are parts of their own, because technology mapping of cit_rfu flat had not finished
# after 78 minutes.
SYN_PARTS_cit_top    = cit_core cit_gbuf cit_kvq cit_stmu cit_dma cit_cmd
SYN_PARTS_cit_core   = cit_fmcu cit_rfu cit_post cit_sas cit_pquant
SYN_PARTS_cit_fmcu   = cit_fmcu_dpu
SYN_PARTS_cit_rfu    = cit_rfu_rfe
SYN_PARTS_cit_post   = cit_fp32_mul cit_recip
SYN_PARTS_cit_pquant = cit_fp32_mul cit_recip
SYN_PARTS_cit_kvq    = cit_fp32_mul cit_recip

SYN_OPTIONS_cit_top  = CIT_HAS_STA CIT_HAS_SKIP CIT_HAS_INT8OUT
SYN_OPTIONS_cit_core = HAS_SKIP HAS_INT8OUT
SYN_OPTIONS_cit_cmd  = HAS_STA HAS_SKIP HAS_INT8OUT
SYN_OPTIONS_cit_stmu = HAS_STA
SYN_OPTIONS_cit_rfu     = HAS_SKIP
SYN_OPTIONS_cit_rfu_rfe = HAS_SKIP
SYN_OPTIONS_cit_post    = HAS_INT8OUT

SYN_PARTS_DIR = $(abspath $(BUILD))/syn/parts
STA          ?= sta

# Linking all four cores at once needs more memory than these machines have free, so a
# core is linked and timed on its own and joins cit_top as a timing model of its ports. A
# core alone is about 2.5 million cells, so its FMCU, RFU and Post join it the same way.
# SYN_MODEL_PARTS= links the whole block instead. A model sits beside the part netlists of
# its variant, so the FMCU model serves both builds.
SYN_MODEL_PARTS ?= cit_core cit_fmcu cit_rfu cit_post
SYN_MODELS_DIR   = $(abspath $(BUILD))/syn/models

# Parts named in SYN_LINK_OPEN stay black boxes in a linked run, so the paths between the
# other parts can be timed before every part has been synthesized. Paths through them are
# not timed. Such a run works in <unit>_<build>_open, runs again every time, and writes no
# timing model, so a parent never reads a model with parts missing.
SYN_LINK_OPEN ?=

# The largest parts come first, so that make -j starts them first. A part under several
# parents is listed once, where it first appears.
syn_is_model  = $(and $(filter $(1),$(SYN_MODEL_PARTS)),$(filter-out $(1),$(UNIT)))
syn_unique    = $(if $(1),$(firstword $(1)) $(call syn_unique,$(filter-out $(firstword $(1)),$(1))))
syn_tree_all  = $(if $(call syn_is_model,$(1))$(filter $(1),$(SYN_LINK_OPEN)),,$(foreach part,$(SYN_PARTS_$(1)),$(call syn_tree_all,$(part))) $(1))
syn_tree      = $(call syn_unique,$(call syn_tree_all,$(1)))
syn_models    = $(foreach part,$(filter-out $(SYN_LINK_OPEN),$(SYN_PARTS_$(1))),$(if $(call syn_is_model,$(part)),$(part),$(call syn_models,$(part))))
syn_variant   = $(if $(SYN_OPTIONS_$(1)),$(SYN_BUILD),common)
syn_model_dir = $(SYN_MODELS_DIR)/$(call syn_variant,$(1))/$(1)
SYN_MODELS    = $(foreach part,$(call syn_models,$(UNIT)),$(call syn_model_dir,$(part)))
syn_netlist   = $(SYN_PARTS_DIR)/$(call syn_variant,$(1))/$(1)/linked.v
syn_option    = $(or $(patsubst -GCIT_$(1)=%,%,$(filter -GCIT_$(1)=%,$(shell cat $(FLIST_$(2))))),1)
syn_params    = $(foreach option,$(SYN_OPTIONS_$(1)),$(option) $(call syn_option,$(option:CIT_%=%),$(2)))
SYN_NETLISTS  = $(foreach part,$(call syn_tree,$(UNIT)),$(call syn_netlist,$(part)))
syn_subtree   = $(foreach part,$(SYN_PARTS_$(1)),$(part) $(call syn_subtree,$(part)))
SYN_OPEN_HERE = $(filter $(SYN_LINK_OPEN),$(call syn_subtree,$(UNIT)))
SYN_LINK_WORK = $(SYN_WORK)$(if $(SYN_OPEN_HERE),_open)

.PHONY: synth synth-part place

# One part alone, as make synth UNIT=cit_top runs it.
synth-part: $(patsubst %/linked.v,%/timing.log,$(call syn_netlist,$(UNIT)))

ifneq ($(SYN_PARTS_$(UNIT)),)
synth: $(SYN_LINK_WORK)/link_timing.log
else
synth:
	@mkdir -p $(SYN_WORK)
	$(SYN_FLOW) synth
	$(call SYN_REPORT,synth) > $(SYN_WORK)/synth_timing.log 2>&1
	@{ grep "^SUMMARY" $(SYN_WORK)/synth_timing.log; grep -m 2 -E "^(Startpoint|Endpoint):" $(SYN_WORK)/synth_timing.log; } | \
	  sed 's/^SUMMARY /$(UNIT) synth: /' | tee $(SYN_WORK)/synth_summary.txt
	@grep -q 'SUMMARY setup_WC' $(SYN_WORK)/synth_timing.log
endif

# Placement alone, timed with estimated wires, for units too large to route here.
place:
	@mkdir -p $(SYN_WORK)
	$(SYN_FLOW) place
	$(call SYN_REPORT,place) > $(SYN_WORK)/place_timing.log 2>&1
	@{ grep "^SUMMARY" $(SYN_WORK)/place_timing.log; grep -m 2 -E "^(Startpoint|Endpoint):" $(SYN_WORK)/place_timing.log; } | \
	  sed 's/^SUMMARY /$(UNIT) place: /' | tee $(SYN_WORK)/place_summary.txt
	@grep -q 'SUMMARY setup_WC' $(SYN_WORK)/place_timing.log

# One part: the flow up to its Yosys netlist, with its own parts as black boxes, and the
# netlist timed alone against the port budget.
SYN_PART_FLOW = cd $(@D) && env -u MAKEFLAGS -u MFLAGS $(MAKE) --no-print-directory \
  -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_DIR)/config.mk \
  WORK_HOME=$(@D) \
  FLOW_HOME=$(FLOW_HOME) \
  SYN_DIR=$(SYN_DIR) \
  RTL_DIR=$(CURDIR)/rtl \
  DESIGN_NAME=$(*F) \
  VERILOG_FILES="$(sort $(abspath $(filter %.sv,$(shell cat $(FLIST_$(if $(filter common,$(*D)),default,$(*D))))) \
    $(wildcard rtl/*_pkg.sv)))" \
  VERILOG_TOP_PARAMS="$(call syn_params,$(*F),$(if $(filter common,$(*D)),default,$(*D)))" \
  SYNTH_BLACKBOXES="$(SYN_PARTS_$(*F))" \
  SYNTH_MEMORY_MAX_BITS=$(SYN_MEMORY_MAX_BITS) \
  NUM_CORES=$(SYN_CORES)

$(SYN_PARTS_DIR)/%/netlist.v:
	@mkdir -p $(@D)
	$(SYN_PART_FLOW) $(@D)/results/asap7/$(*F)/base/1_2_yosys.v > $(@D)/synth.log 2>&1
	cp $(@D)/results/asap7/$(*F)/base/1_2_yosys.v $@

.PRECIOUS: $(SYN_PARTS_DIR)/%/netlist.v $(SYN_PARTS_DIR)/%/linked.v

# A part netlist can be taken from another run of this flow on the same RTL, given as
# PART=FILE in SYN_IMPORT, where FILE is the netlist.v of a part run or the 1_2_yosys.v of a
# unit run without parts. It is copied again whenever FILE is newer, and its synthesis log
# comes with it when there is one.
SYN_IMPORT ?=
syn_import_file = $(patsubst $(1)=%,%,$(filter $(1)=%,$(SYN_IMPORT)))
define syn_import_rule
$(patsubst %/linked.v,%/netlist.v,$(call syn_netlist,$(1))): $(2)
	@mkdir -p $$(@D)
	cp $$< $$@
	-cp $$(firstword $$(wildcard $$(<D)/synth.log $$(<D)/../../../../logs/asap7/$(1)/base/1_2_yosys.log)) $$(@D)/synth.log
endef
$(foreach import,$(SYN_IMPORT),$(eval $(call syn_import_rule,$(firstword $(subst =, ,$(import))),$(call syn_import_file,$(firstword $(subst =, ,$(import)))))))

# OpenSTA reads no parameter values on an instance, so they are dropped. Every part is
# synthesized with the values that its parent passes.
$(SYN_PARTS_DIR)/%/linked.v: $(SYN_PARTS_DIR)/%/netlist.v
	awk '/^  [A-Za-z_0-9]+ #\($$/ { sub(/ #\($$/, ""); name = $$0; skip = 1; next } \
	  skip && /^  \) / { sub(/^  \)/, name); skip = 0 } !skip' $< > $@

# OpenSTA reads its script as it runs, so each run takes a copy.
$(SYN_PARTS_DIR)/%/timing.log: $(SYN_PARTS_DIR)/%/linked.v
	cp $(SYN_DIR)/link.tcl $(SYN_DIR)/worst_paths.tcl $(@D)/
	$(SYN_PART_FLOW) run OPENROAD_EXE=$(shell command -v $(STA)) RUN_SCRIPT=$(@D)/link.tcl \
	  RUN_LOG_NAME_STEM=part SYN_NETLISTS=$< SYN_PARTS=$(*F) SYN_BLACK_BOXES="$(SYN_PARTS_$(*F))" \
	  > $@.tmp 2>&1
	@grep -q 'SUMMARY setup_WC' $@.tmp
	@mv $@.tmp $@
	@grep -h "Elapsed time" $(@D)/synth.log | sed 's/^/$(*F) $(*D): /'
	@grep "^SUMMARY" $@ | sed 's/^SUMMARY /$(*F) $(*D): /'

# The linked netlist is timed by OpenSTA under the flow's environment, at both corners.
$(SYN_LINK_WORK)/link_timing.log: $(foreach model,$(SYN_MODELS),$(model)/$(notdir $(model))_WC.lib) \
    $(SYN_NETLISTS) $(SYN_NETLISTS:linked.v=timing.log) $(if $(SYN_OPEN_HERE),syn-always)
	@mkdir -p $(@D) $(SYN_WORK)
	cp $(SYN_DIR)/link.tcl $(SYN_DIR)/worst_paths.tcl $(@D)/
	$(SYN_FLOW) run OPENROAD_EXE=$(shell command -v $(STA)) RUN_SCRIPT=$(@D)/link.tcl \
	  WORK_HOME=$(@D) RUN_LOG_NAME_STEM=link SYN_NETLISTS="$(SYN_NETLISTS)" SYN_PARTS="$(call syn_tree,$(UNIT))" \
	  SYN_BLACK_BOXES="$(SYN_OPEN_HERE)" SYN_MODELS="$(SYN_MODELS)" \
	  SYN_MODEL_DIR="$(if $(SYN_OPEN_HERE),,$(if $(filter $(UNIT),$(SYN_MODEL_PARTS)),$(call syn_model_dir,$(UNIT))))" \
	  > $@.tmp 2>&1
	@grep -q 'SUMMARY setup_WC' $@.tmp
	@mv $@.tmp $@
	@grep "^SUMMARY" $@ | sed 's/^SUMMARY /$(UNIT) $(SYN_BUILD)$(if $(SYN_OPEN_HERE), without $(SYN_OPEN_HERE)): /' | \
	  tee $(@D)/synth_summary.txt

.PHONY: syn-always

$(SYN_MODELS_DIR)/%_WC.lib:
	$(MAKE) synth UNIT=$(*F) SYN_BUILD=$(SYN_BUILD) SYN_LINK_OPEN= SYN_IMPORT="$(SYN_IMPORT)"
	test -f $@

# RAM WRAPPER CHECK
# Each shape that the RTL instantiates is synthesized with its macros and simulated against
# the behavioural model of the wrapper. DEPTHxWIDTH@LIMIT is an instance that sets FLOP_MAX_BITS.
RAM_SP_SHAPES   := 1024x256
RAM_1R1W_SHAPES := 16x512 32x512 32x128 49x270 64x512 1024x512 32x256 64x256 128x256 256x256 256x544 16x256 \
	128x64 72x270 64x128 64x32@0 128x16@0 42x48@0 8x256@0 30x286@0 14x274@0
RAM_LIBS         = $(foreach m,fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64 fakeregfile_128x64,$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
RAM_CHECK_DIR    = $(abspath $(BUILD))/syn/ram_check

.PHONY: ram-check
ram-check:
	@mkdir -p $(RAM_CHECK_DIR)
	@set -e; for kind in sp 1r1w; do \
	  if [ $$kind = sp ]; then shapes="$(RAM_SP_SHAPES)"; single=1; else shapes="$(RAM_1R1W_SHAPES)"; single=0; fi; \
	  for entry in $$shapes; do \
	    shape=$${entry%@*}; limit=4096; case $$entry in *@*) limit=$${entry#*@};; esac; \
	    depth=$${shape%x*}; width=$${shape#*x}; stem=$(RAM_CHECK_DIR)/$${kind}_$${shape}_$$limit; \
	    $(YOSYS) -q -l $$stem.log -p "read_liberty -lib $(RAM_LIBS); \
	      read_slang -D CIT_FAKERAM --top cit_ram_$$kind -G DEPTH=$$depth -G WIDTH=$$width \
	      $$([ $$kind = 1r1w ] && echo -G FLOP_MAX_BITS=$$limit) rtl/cit_ram_$$kind.sv; \
	      synth -flatten -top cit_ram_$$kind; rename cit_ram_$$kind cit_ram_$${kind}_mapped; \
	      tee -o $$stem.stat stat; write_verilog -noattr $$stem.v"; \
	    if [ $$((depth * width)) -gt $$limit ]; then grep -q fake $$stem.stat; fi; \
	    $(IVERILOG) -g2012 -o $$stem.vvp -P ram_check_tb.SINGLE_PORT=$$single \
	      -P ram_check_tb.DEPTH=$$depth -P ram_check_tb.WIDTH=$$width \
	      syn/ram_check_tb.sv rtl/cit_ram_$$kind.sv $$stem.v syn/fakeram_models.v; \
	    $(VVP) -n $$stem.vvp | tee $$stem.out | grep -E 'PASS|FAIL|MISMATCH'; \
	    grep -q '^PASS' $$stem.out; \
	  done; \
	done
