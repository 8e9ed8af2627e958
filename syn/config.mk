# =============================================================================
# config.mk
# Layout settings for one unit of mtn_mimo
# =============================================================================

# UNIT names the module, UNIT_NETLIST its synthesized netlist
SYN_DIR                   := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM            = asap7
export DESIGN_NAME         = $(UNIT)
export DESIGN_NICKNAME     = $(UNIT)
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export SDC_FILE            = $(SYN_DIR)layout.sdc

# =============================================================================
# Corners and libraries
# =============================================================================

export CORNER              = WC
export CORNERS             = WC BC
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The kit has no GDS of the register files
export GDS_ALLOW_EMPTY     = fake.*

# =============================================================================
# Floorplan and placement
# =============================================================================

export CORE_UTILIZATION   ?= 50
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY      ?= 0.60
export MACRO_PLACE_HALO    = 2 2

# The die edge must hold every port pin. These units have over 7,000 port
# bits and little logic, so their cores are set larger than their cells need.
ifeq ($(UNIT),mtn_monitor)
  export CORE_UTILIZATION  = 12
endif
ifeq ($(UNIT),mtn_normalizer)
  export CORE_UTILIZATION  = 20
endif

# A sparser core spreads the 73 register files of the DMA
ifeq ($(UNIT),mtn_dma)
  export CORE_UTILIZATION  = 30
endif

# Global routing congested beside the register files of the A queue at 50%
ifeq ($(UNIT),mtn_gram)
  export CORE_UTILIZATION  = 40
endif

# =============================================================================
# Timing repair and routing
# =============================================================================

export HOLD_SLACK_MARGIN   = 10
export SETUP_SLACK_MARGIN  = 0
export SKIP_LAST_GASP      = 1

# The flow repairs slew and capacitance before its hold repair at the end of
# global routing, so a hold buffer added there is never checked against the
# limits. Both are repaired once more after that step.
export POST_GLOBAL_ROUTE_TCL = $(SYN_DIR)slew_repair.tcl
export HOLD_BUFFER_PERCENT  ?= 20

# The port delays move to the built clock tree after CTS, and the flow's
# timing repair of that step runs in the same script, after the move.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL          = $(SYN_DIR)port_clock.tcl

# rst_ni is timed from CTS on. Its recovery and removal at each corner are
# added to the final report.
export POST_FINAL_REPORT_TCL = $(SYN_DIR)final_checks.tcl
