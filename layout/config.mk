# ============================================================================
# config.mk : ASAP7 layout of one unit under the flow scripts
# ============================================================================

# DESIGN_NAME and the synthesized netlist are given on the command line
LAYOUT_HOME := $(abspath $(dir $(DESIGN_CONFIG)))

export PLATFORM        = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE        = $(LAYOUT_HOME)/../syn/mln_dcls_top.sdc
export VERILOG_FILES   = $(SYNTH_NETLIST_FILES)

# ============================================================================
# Corners
# ============================================================================

# Setup and hold are timed at both corners. The macro libraries have one
# corner only and are read at both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Macros
# ============================================================================

MACRO_LIB_DIR = $(PLATFORM_DIR)/lib/NLDM
MACRO_LEF_DIR = $(PLATFORM_DIR)/lef

MACROS_mln_icache      = fakeram7_256x256 fakeram7_256x32 fakeram7_64x28
MACROS_mln_golden_file = fakeregfile_64x64

export ADDITIONAL_LEFS  = $(foreach macro,$(MACROS_$(DESIGN_NAME)),$(MACRO_LEF_DIR)/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACROS_$(DESIGN_NAME)),$(MACRO_LIB_DIR)/$(macro).lib)
export MACRO_PLACE_HALO = 2 2

# The fake macros have no layout
export GDS_ALLOW_EMPTY  = fake.*

# ============================================================================
# Floorplan and placement
# ============================================================================

CORE_UTILIZATION_DEFAULT          = 45
CORE_UTILIZATION_mln_icache       = 35
CORE_UTILIZATION_mln_golden_file  = 40
CORE_UTILIZATION_mln_lockstep_cmp = 30
CORE_UTILIZATION_mln_axi_master   = 30
CORE_UTILIZATION_mln_scrubber     = 25
CORE_UTILIZATION_mln_pair_ctrl    = 25

export CORE_UTILIZATION = $(or $(CORE_UTILIZATION_$(DESIGN_NAME)),$(CORE_UTILIZATION_DEFAULT))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# Most units have more ports than a die of their area has pin slots on every
# second track, so pins may take every track
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks

# ============================================================================
# Timing repair
# ============================================================================

# Hold is repaired with a margin, so routing parasitics do not undo it
export HOLD_SLACK_MARGIN = 15

# Setup is repaired with a margin too, because the routed parasitics cost up
# to about 30 ps more than the global route estimate on short hold-buffered
# paths. It stays at 20 ps, since the R beats cross the AXI master unregistered
# in a window of 40 ps at BC to 159 ps at WC, which has no room for a 30 ps
# setup margin beside the hold margin.
export SETUP_SLACK_MARGIN = 20

# ============================================================================
# Hooks
# ============================================================================

# The reset nets are left unbuffered by synthesis, so the floorplan repair
# times data pins only. Recovery and removal are timed from placement on.
export PRE_FLOORPLAN_TCL  = $(LAYOUT_HOME)/floorplan_pre.tcl
export POST_FLOORPLAN_TCL = $(LAYOUT_HOME)/floorplan_post.tcl
export POST_CTS_TCL       = $(LAYOUT_HOME)/cts_post.tcl

# Slack at each corner and unrouted nets, read by the report check
export POST_FINAL_REPORT_TCL = $(LAYOUT_HOME)/final_summary.tcl
