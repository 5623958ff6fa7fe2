# Unit layout on ASAP7

# DESIGN_NAME names the unit and comes from the make command line
SYN_DIR     := $(patsubst %/,%,$(dir $(abspath $(DESIGN_CONFIG))))
PROJECT_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

export PLATFORM = asap7

# Sources and constraints
export VERILOG_FILES        = $(addprefix $(PROJECT_DIR)/,$(filter %.sv,$(shell cat $(PROJECT_DIR)/rtl/ifu.f)))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl
export SDC_FILE             = $(SYN_DIR)/constraints.sdc

# Macros: every model in rtl/macros is a PDK macro that a RAM wrapper can pick
RAM_MACROS := $(basename $(notdir $(wildcard $(PROJECT_DIR)/rtl/macros/*.sv)))
export ADDITIONAL_LEFS  = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# Leave channels between the small RAM macros, whose pins crowd the routing at higher figures
export CORE_UTILIZATION  = 30
# The fetch control passes the cache lines and fill buffer lines through its multiplexers, so it has
# about 8,000 port bits, more than the edge of a die at 30% holds
ifeq ($(DESIGN_NAME),dif_fetch_control)
export CORE_UTILIZATION  = 10
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# Give the two smallest units a fixed core of two power strap pitches, because at the utilization
# above their core is narrower than one M6 strap and the power grid cannot be built
ifneq ($(filter $(DESIGN_NAME),dif_sweep_limit dif_side_join),)
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 15 15
export CORE_AREA        = 2 2 13 13
endif

# Repair hold with a margin in dif_bpu, whose repair checkpoint registers drive its ports with no
# logic between, because at no margin its routed BC hold ended 0.5 ps short
ifeq ($(DESIGN_NAME),dif_bpu)
export HOLD_SLACK_MARGIN = 10
endif

# Repair hold with a margin in dif_icache, whose install data ports reach the data macros' inputs
# with no logic between, because at no margin its routed WC hold ended 0.6 ps short on one of them
ifeq ($(DESIGN_NAME),dif_icache)
export HOLD_SLACK_MARGIN = 10
endif

# Repair hold with a margin in dif_uop_queue, whose cached-block lanes reach the bus ports through
# one select (hit_uops_i to uop_o), because at no margin its routed BC hold ended 6.7 ps short
ifeq ($(DESIGN_NAME),dif_uop_queue)
export HOLD_SLACK_MARGIN = 10
endif

# Put pins on every track, because the decode and delivery units have more port bits than a die of
# their area holds at the default spacing
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Time the reset net once placement has buffered it
export PRE_CTS_TCL = $(SYN_DIR)/reset_timing.tcl
export POST_CTS_TCL = $(SYN_DIR)/hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/unit_report.tcl
