# =============================================================================
# config.mk : layout settings of one unit in the ASAP7 flow
# =============================================================================

# The flow is called with UNIT set to a unit's folder name and WORK_HOME set
# to that unit's build folder, which holds the synthesized netlist.

PNR_HOME := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_HOME := $(patsubst %/,%,$(dir $(PNR_HOME)))

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM            = asap7
export DESIGN_NAME         = tbr_$(UNIT)
export DESIGN_NICKNAME     = $(UNIT)
export SYNTH_NETLIST_FILES = $(WORK_HOME)/synth/netlist.v
export SDC_FILE            = $(REPO_HOME)/syn/tbr_unit.sdc

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

# every macro that the RAM wrappers can pick; the macros have one corner
MACRO_NAMES = fakeram7_2048x39     \
              fakeram_256x64       \
              fakeram7_256x256     \
              fakeram7_128x64      \
              fakeram7_64x256      \
              fakeregfile_128x64

export ADDITIONAL_LEFS  = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Vias are kept out of the open strip between a macro's pins and its
# obstruction, which the router could not space from the macro's stripes.
export POST_MACRO_PLACE_TCL = $(PNR_HOME)/macro_pin_strips.tcl

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

# Units with macros get a lower cell share of the core, as the macros and
# their halos take part of it.
CORE_UTILIZATION_clk       = 50
CORE_UTILIZATION_gmii_rx   = 50
CORE_UTILIZATION_classify  = 45
CORE_UTILIZATION_regs      = 30
CORE_UTILIZATION_dd        = 40
CORE_UTILIZATION_gpub      = 35
CORE_UTILIZATION_tx        = 30
CORE_UTILIZATION_gsub      = 35
CORE_UTILIZATION_hsr_parse = 50
CORE_UTILIZATION_hsr_dd    = 40
CORE_UTILIZATION_hsr_tx    = 45
CORE_UTILIZATION_hsr_regs  = 45

# The one RAM of the HSR forwarding unit is taller than the core that its
# cells would need, so the share is set low enough for the RAM to fit.
CORE_UTILIZATION_hsr_fwd   = 10

# The HSR host unit takes a high share despite its seven RAMs, because a
# larger die deepens the clock tree and the hold padding on its wide inputs
# then costs setup.
CORE_UTILIZATION_hsr_host  = 60

export CORE_UTILIZATION  ?= $(CORE_UTILIZATION_$(UNIT))
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60

# Timing repair keeps 50 ps of setup slack in hand, so that hold padding on
# the inputs cannot spend the last of it before detailed routing adds its
# parasitics.
export SETUP_SLACK_MARGIN ?= 50

# Reset ports get their delays once the reset trees are built.
export PRE_CTS_TCL = $(PNR_HOME)/reset_delays.tcl

# Timing of each corner alone and a count of unrouted nets, for the summary
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/final_checks.tcl
