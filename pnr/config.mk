# =============================================================================
# config.mk : layout of one unit at a reduced size, ASAP7
# =============================================================================

GSV_ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
PNR_UNIT   ?= ctrl
PNR_TOP    ?= gsv_ctrl
PNR_P      ?= 16
PNR_PARAMS ?=

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM           = asap7
export DESIGN_NAME        = $(PNR_TOP)
export DESIGN_NICKNAME    = $(PNR_UNIT)_p$(PNR_P)

GSV_LISTS                := $(shell sed -n 's/^-F //p' $(GSV_ROOT)/rtl/gsv.f)
export VERILOG_FILES     := $(foreach list,$(GSV_LISTS),\
                              $(addprefix $(GSV_ROOT)/rtl/$(dir $(list)),$(shell sed 's://.*::' $(GSV_ROOT)/rtl/$(list))))
export VERILOG_TOP_PARAMS = P $(PNR_P) $(PNR_PARAMS)
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE           = $(GSV_ROOT)/pnr/gsv.sdc

# -----------------------------------------------------------------------------
# Corners, slow for setup and fast for hold
# -----------------------------------------------------------------------------
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
# The control unit has about 1,150 port bits on 800 um2 of cells, so the core
# is kept sparse to leave the pins enough edge.
export CORE_UTILIZATION  ?= 30
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.55
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*
