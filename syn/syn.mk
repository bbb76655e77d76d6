# SYNTHESIS AND LAYOUT
FLOW_HOME  ?= /opt/orfs/flow
IVERILOG   ?= iverilog
VVP        ?= vvp
UNIT       ?= cit_top
SYN_BUILD  ?= default
SYN_CORES  ?= 2

SYN_DIR    := $(CURDIR)/syn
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
  $(if $(CORE_UTILIZATION),CORE_UTILIZATION=$(CORE_UTILIZATION)) \
  $(if $(SYNTH_HIERARCHICAL),SYNTH_HIERARCHICAL=$(SYNTH_HIERARCHICAL))

SYN_REPORT = $(SYN_FLOW) run RUN_SCRIPT=$(SYN_DIR)/report.tcl RUN_LOG_NAME_STEM=report_$(1) REPORT_STAGE=$(1)

.PHONY: synth place pnr

synth:
	@mkdir -p $(SYN_WORK)
	$(SYN_FLOW) synth
	$(call SYN_REPORT,synth) > $(SYN_WORK)/synth_timing.log 2>&1
	@{ grep "^SUMMARY" $(SYN_WORK)/synth_timing.log; grep -m 2 -E "^(Startpoint|Endpoint):" $(SYN_WORK)/synth_timing.log; } | \
	  sed 's/^SUMMARY /$(UNIT) synth: /' | tee $(SYN_WORK)/synth_summary.txt
	@grep -q 'SUMMARY setup_WC' $(SYN_WORK)/synth_timing.log

# Placement alone, timed with estimated wires, for units too large to route here.
place:
	@mkdir -p $(SYN_WORK)
	$(SYN_FLOW) place
	$(call SYN_REPORT,place) > $(SYN_WORK)/place_timing.log 2>&1
	@{ grep "^SUMMARY" $(SYN_WORK)/place_timing.log; grep -m 2 -E "^(Startpoint|Endpoint):" $(SYN_WORK)/place_timing.log; } | \
	  sed 's/^SUMMARY /$(UNIT) place: /' | tee $(SYN_WORK)/place_summary.txt
	@grep -q 'SUMMARY setup_WC' $(SYN_WORK)/place_timing.log

# RAM WRAPPER CHECK
# Each shape that the RTL instantiates is synthesized with its macros and simulated against
# the behavioural model of the wrapper.
RAM_SP_SHAPES   := 1024x256
RAM_1R1W_SHAPES := 16x512 32x512 48x270 64x512 1024x512 32x256 64x256 128x256 256x256 256x544 16x256
RAM_LIBS         = $(foreach m,fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64 fakeregfile_128x64,$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
RAM_CHECK_DIR    = $(abspath $(BUILD))/syn/ram_check

.PHONY: ram-check
ram-check:
	@mkdir -p $(RAM_CHECK_DIR)
	@set -e; for kind in sp 1r1w; do \
	  if [ $$kind = sp ]; then shapes="$(RAM_SP_SHAPES)"; single=1; else shapes="$(RAM_1R1W_SHAPES)"; single=0; fi; \
	  for shape in $$shapes; do \
	    depth=$${shape%x*}; width=$${shape#*x}; stem=$(RAM_CHECK_DIR)/$${kind}_$$shape; \
	    $(YOSYS) -q -l $$stem.log -p "read_liberty -lib $(RAM_LIBS); \
	      read_slang -D CIT_FAKERAM --top cit_ram_$$kind -G DEPTH=$$depth -G WIDTH=$$width rtl/cit_ram_$$kind.sv; \
	      synth -flatten -top cit_ram_$$kind; rename cit_ram_$$kind cit_ram_$${kind}_mapped; \
	      tee -o $$stem.stat stat; write_verilog -noattr $$stem.v"; \
	    if [ $$((depth * width)) -gt 4096 ]; then grep -q fake $$stem.stat; fi; \
	    $(IVERILOG) -g2012 -o $$stem.vvp -P ram_check_tb.SINGLE_PORT=$$single \
	      -P ram_check_tb.DEPTH=$$depth -P ram_check_tb.WIDTH=$$width \
	      syn/ram_check_tb.sv rtl/cit_ram_$$kind.sv $$stem.v syn/fakeram_models.v; \
	    $(VVP) -n $$stem.vvp | tee $$stem.out | grep -E 'PASS|FAIL|MISMATCH'; \
	    grep -q '^PASS' $$stem.out; \
	  done; \
	done
