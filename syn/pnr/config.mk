# =============================================================================
# config.mk : layout of the 32 x 64 build on ASAP7
# =============================================================================

# PNR_UNIT names the top of the run and PNR_NETLIST its synthesized netlist.
# PNR_BLOCK_RESULTS holds the results of the column run, whose abstract the
# run of oq_top places as a macro.
PNR_UNIT          ?= oq_column
PNR_NETLIST       ?=
PNR_BLOCK         := oq_column
PNR_BLOCK_RESULTS ?=
PNR_HOME          := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM            = asap7
export DESIGN_NAME         = $(PNR_UNIT)
export DESIGN_NICKNAME     = oq_$(PNR_UNIT:oq_%=%)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_HOME)pnr.sdc

# -----------------------------------------------------------------------------
# Corners and macros
# -----------------------------------------------------------------------------

PNR_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64

export CORNERS         = WC BC
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# The channels between the columns of oq_top carry the nets that reach the
# core from the die edge. With halos of 2 um the global router found 828 nets
# to cross one channel of 8 um that has 611 tracks.
ifeq ($(PNR_UNIT),oq_top)
export MACRO_PLACE_HALO = 8 8
else
export MACRO_PLACE_HALO = 2 2
endif

# The column is a macro of oq_top, which reaches its M6 supply stripes from
# M7, so the column's signals keep below M7
ifeq ($(PNR_UNIT),oq_column)
export MAX_ROUTING_LAYER = M6
endif

# The columns of oq_top are macros, with the timing models of the column run
# at each corner. They take their power on M6 stripes, so oq_top has a grid
# of its own that reaches them from M7.
ifeq ($(PNR_UNIT),oq_top)
export ADDITIONAL_LEFS += $(PNR_BLOCK_RESULTS)/$(PNR_BLOCK).lef
export ADDITIONAL_GDS   = $(PNR_BLOCK_RESULTS)/6_final.gds
export WC_LIB_FILES    += $(PNR_BLOCK_RESULTS)/$(PNR_BLOCK)_WC.lib
export BC_LIB_FILES    += $(PNR_BLOCK_RESULTS)/$(PNR_BLOCK)_BC.lib
export PDN_TCL          = $(PNR_HOME)pdn_top.tcl
endif

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# -----------------------------------------------------------------------------
# Clock tree and timing repair
# -----------------------------------------------------------------------------

# Small sink clusters keep the flops of one leaf buffer of the column close
# together, which cuts the local skew between a launch and a capture flop.
# oq_top keeps the default clusters, because small ones gave the branch to
# each column clock pin 15 buffers and a slew beyond the pin's limit.
ifeq ($(PNR_UNIT),oq_column)
export CTS_CLUSTER_SIZE     = 10
export CTS_CLUSTER_DIAMETER = 25
endif

# Hold is repaired on the estimates of placement and global routes. The
# margin (ps) absorbs what the detailed routes add, because the flow has no
# hold repair after detailed routing.
export HOLD_SLACK_MARGIN = 20

# -----------------------------------------------------------------------------
# Hooks
# -----------------------------------------------------------------------------

# A reset net that synthesis leaves without buffers reaches thousands of
# registers until repair_design buffers it after placement, so the
# floorplan's repair times data paths only. The reset nets are timed again
# before the floorplan's constraints are written.
export PRE_FLOORPLAN_TCL  = $(PNR_HOME)reset_paths_off.tcl
export POST_FLOORPLAN_TCL = $(PNR_HOME)reset_paths_on.tcl

# Worst setup and hold slack per corner and clock, for the report script
export POST_FINAL_REPORT_TCL = $(PNR_HOME)slack_report.tcl
