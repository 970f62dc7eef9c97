export DESIGN_NAME     = srg_top
export DESIGN_NICKNAME = srg_top
export PLATFORM        = ihp-sg13g2

PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# NETLIST AND CONSTRAINTS
# The synthesized netlist of the layout build is given on the command line as SYNTH_NETLIST_FILES.
export SDC_FILE = $(PNR_DIR)/../syn/srg_top.sdc

# SRAM MACROS
# Only the macros that the netlist instantiates are read.
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
ifndef SRAM_MACROS
SRAM_MACROS := $(sort $(shell grep -ho '^ *RM_IHPSG13_[0-9A-Za-z_]*' $(SYNTH_NETLIST_FILES)))
endif
export SRAM_MACROS

export ADDITIONAL_LEFS      = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS       = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)

# CORNERS
export CORNERS         = slow fast
export TNS_END_PERCENT = 100

# REPAIR MARGINS
# Timing repair at the floorplan, after the clock tree and after global routing aims at these
# margins rather than at zero slack. A path moves by 0.1 to 0.2 ns from one layout to the next and
# again from global to detailed routing, so setup is repaired to 0.25 ns.
export SETUP_SLACK_MARGIN = 0.25
# A layout repaired to 0.2 ns of hold ended at -0.1 ns at the fast corner after detailed routing,
# so hold is repaired to 0.3 ns.
export HOLD_SLACK_MARGIN  = 0.3
# The flow drops its own margins before detailed routing, so the repair on routed wires reads
# them under these names.
export ROUTED_SETUP_MARGIN = $(SETUP_SLACK_MARGIN)
export ROUTED_HOLD_MARGIN  = $(HOLD_SLACK_MARGIN)

# FLOORPLAN
export CORE_UTILIZATION    ?= 45
export CORE_ASPECT_RATIO   ?= 1
export MACRO_PLACE_HALO     = 20 20
export MACRO_PLACEMENT_TCL  = $(PNR_DIR)/macro_place.tcl
export PDN_TCL              = $(PNR_DIR)/pdn.tcl

# PLACEMENT AND ROUTING
export PLACE_DENSITY ?= 0.60
export NUM_CORES     ?= 2
export PRE_FLOORPLAN_TCL  = $(PNR_DIR)/floorplan_pre.tcl
export POST_FLOORPLAN_TCL = $(PNR_DIR)/floorplan_post.tcl

# The decap cells of the library break rule M1.b of the PDK's DRC deck beside each other, so only
# fill cells close the rows.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
