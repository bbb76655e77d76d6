# DESIGN
# DESIGN_NAME, VERILOG_FILES and VERILOG_TOP_PARAMS come from syn/syn.mk.
export PLATFORM           = asap7
export SDC_FILE           = $(SYN_DIR)/constraints.sdc
export VERILOG_INCLUDE_DIRS = $(RTL_DIR)

# The RAM wrappers map onto the fakeram macros only under this define. Yosys defines
# SYNTHESIS for every read, elaboration checks included, and those have no macro views.
export VERILOG_DEFINES    = -D CIT_FAKERAM

# SYNTHESIS
# The generic abc pass inside Yosys' synth restructures the Kogge-Stone carry trees and
# costs cit_fp32_add 100 ps, so it is skipped. The flow's Liberty abc still maps the logic.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc $(if $(filter $(DESIGN_NAME),$(SYNTH_NOSHARE_UNITS)),-noshare)

# The SAT-based resource sharing pass had not finished on cit_core after 6 minutes, and the
# hierarchical top level was still in it after 66 minutes. The large units skip it, which
# costs only the area of operators that could have been shared.
SYNTH_NOSHARE_UNITS = cit_core cit_top
export SYNTH_OPERATIONS_ARGS = -extra-map $(FLOW_HOME)/platforms/common/lcu_kogge_stone.v -booth

# The platform's full-adder map costs cit_fp32_add 510 ps of slack, so it is left empty.
export ADDER_MAP_FILE     =

# CORNERS
export CORNER             = WC
export CORNERS            = WC BC

# MACROS
FAKERAMS = fakeram7_256x256 \
           fakeram7_64x256 \
           fakeregfile_128x64 \
           fakeregfile_64x64

export ADDITIONAL_LEFS    = $(foreach m,$(FAKERAMS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS    = $(foreach m,$(FAKERAMS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)

# The fakeram libraries carry one timing arc set, used at both corners.
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION   ?= 40
export CORE_ASPECT_RATIO  = 1
export PLACE_DENSITY      ?= 0.60
export MACRO_PLACE_HALO   = 2 2

# The fakerams have no layout, so their GDS cells are empty.
export GDS_ALLOW_EMPTY    = fake.*

# DMA FLOORPLAN
# The detailed router keeps the routes of a quarter of its workers in memory until that
# quarter is done, so its peak grows with the die area. At 20%, with its 3,003 pins three
# tracks apart, cit_dma reached 12 GB in the first iteration, against 8.8 GB at 40%. At
# 50% the core edge still holds the pins two tracks apart.
ifeq ($(DESIGN_NAME),cit_dma)
CORE_UTILIZATION           = 50
PLACE_DENSITY              = 0.65
endif

# GLOBAL BUFFER FLOORPLAN
# The synthesized netlist is flat, and the hierarchical macro placer made no progress on it
# in 23 minutes, so the 64 bank macros are placed by script. Pins stay off the edges
# beside the bank columns.
ifeq ($(DESIGN_NAME),cit_gbuf)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/cit_gbuf_macros.tcl
export PLACE_PINS_ARGS     = -exclude bottom:* -exclude left:0-360 -exclude right:0-360
endif

# GLOBAL BUFFER BANK FLOORPLAN
# The macro placer put the four macros against the bottom edge of the core with their clock
# pins on it, with or without a fence, and the clock then reached them up to 250 ps after the
# flops that drive them. The macros are placed by script with their clock pins towards the
# flops (Implementation, Layout). At 30% the core leaves channels of about 25 um between
# the macros of a pair.
ifeq ($(DESIGN_NAME),cit_gbuf_bank)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/cit_gbuf_bank_macros.tcl
export PLACE_PINS_ARGS     = -exclude bottom:* -exclude left:0-100 -exclude right:0-100
CORE_UTILIZATION           = 30

# Hold repair at the clock tree and after global route aims 10 ps above zero (in ps, the
# platform's time unit). Without it, hold at BC fell 1.9 ps between global route and the
# extracted layout, onto the write data of the macro that the clock reaches last.
export HOLD_SLACK_MARGIN   = 10
endif

# PIN-LIMITED PARTS
# A part laid out alone can have more ports than the edge of its core holds at the
# utilization above (cit_sas_flow has 2,946 ports on 103 um2 of cells). Once synthesis has
# given the netlist, the utilization is lowered until the edge holds every port.
PART_UTILIZATION := $(CORE_UTILIZATION)
export CORE_UTILIZATION = $(shell python3 $(SYN_DIR)/pin_utilization.py --unit $(DESIGN_NAME) \
  --results $(RESULTS_DIR) --reports $(REPORTS_DIR) --utilization $(PART_UTILIZATION))
