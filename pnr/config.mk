# =============================================================================
# config.mk : layout settings of one unit at the layout size
# =============================================================================

# The make target sets SBK_UNIT (module), SBK_NETLIST (synthesized netlist),
# SBK_SDC and SBK_MACROS (fakeram kinds the unit holds), all as absolute
# paths or names. A part that another layout holds as a block has
# SBK_BLOCK=1, and that parent has SBK_BLOCKS, the path stems of the
# blocks' abstracts.

export PLATFORM               = asap7
export DESIGN_NAME            = $(SBK_UNIT)
export DESIGN_NICKNAME        = $(SBK_UNIT)

export SYNTH_NETLIST_FILES    = $(SBK_NETLIST)
export SDC_FILE               = $(SBK_SDC)

# =============================================================================
# Corners
# =============================================================================

export CORNER                 = WC
export CORNERS                = WC BC

# =============================================================================
# Macros
# =============================================================================

SBK_MACRO_DIR                 = $(PLATFORM_DIR)
SBK_MACRO_LIBS                = $(foreach m,$(SBK_MACROS),$(SBK_MACRO_DIR)/lib/NLDM/$(m).lib)
export ADDITIONAL_LEFS        = $(foreach m,$(SBK_MACROS),$(SBK_MACRO_DIR)/lef/$(m).lef) \
                                $(addsuffix .lef,$(SBK_BLOCKS))
export ADDITIONAL_LIBS        = $(SBK_MACRO_LIBS) $(addsuffix _WC.lib,$(SBK_BLOCKS))
export WC_LIB_FILES           = $(WC_NLDM_LIB_FILES) $(SBK_MACRO_LIBS) $(addsuffix _WC.lib,$(SBK_BLOCKS))
export BC_LIB_FILES           = $(BC_NLDM_LIB_FILES) $(SBK_MACRO_LIBS) $(addsuffix _BC.lib,$(SBK_BLOCKS))
# The macro placer puts the halo on the pin edge alone. 8 um leaves a
# channel for the pins of a 64-bit macro to escape on M4 and M5.
export MACRO_PLACE_HALO       ?= 8 8
export GDS_ALLOW_EMPTY        = fake.*

# A block brings its supply up on M5 inside a ring, and its parent joins
# those pins from M6 stripes, as in the platform's own block flow. The
# abstract closes every layer that the block uses, so the block routes on
# M2 to M5 and leaves M6 and M7 to the parent.
ifeq ($(SBK_BLOCK),1)
export PDN_TCL                = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER      = M5
endif
ifneq ($(SBK_BLOCKS),)
export PDN_TCL                = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
export CORE_MARGIN            = 4
export ADDITIONAL_GDS         = $(addsuffix 6_final.gds,$(dir $(SBK_BLOCKS)))
endif

# =============================================================================
# Floorplan and placement
# =============================================================================

export CORE_UTILIZATION       ?= 40
export PLACE_DENSITY          ?= 0.55
export CORE_ASPECT_RATIO      = 1

# =============================================================================
# Timing closure
# =============================================================================

export HOLD_SLACK_MARGIN      = 15
export SETUP_SLACK_MARGIN     = 0

# =============================================================================
# Hooks
# =============================================================================

export POST_MACRO_PLACE_TCL   = $(dir $(DESIGN_CONFIG))macro_grid.tcl
export POST_FINAL_REPORT_TCL  = $(dir $(DESIGN_CONFIG))corners.tcl

# A layout that sets SBK_HOLD_BUFFERS repairs hold once more after the
# clock tree, with that cap on added buffers in percent.
ifneq ($(SBK_HOLD_BUFFERS),)
export POST_CTS_TCL           = $(dir $(DESIGN_CONFIG))hold_repair.tcl
endif
