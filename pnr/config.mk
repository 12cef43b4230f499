# =============================================================================
# config.mk : layout of one unit at a reduced size, ASAP7
# =============================================================================

GSV_ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
PNR_UNIT   ?= ctrl
PNR_TOP    ?= gsv_ctrl
PNR_P      ?= 16
PNR_PARAMS ?=
# Slot modules have no P, so they take their parameters from PNR_PARAMS alone
PNR_SIZED  ?= 1

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM           = asap7
export DESIGN_NAME        = $(PNR_TOP)
export DESIGN_NICKNAME    = $(PNR_UNIT)_p$(PNR_P)

GSV_LISTS                := $(shell sed -n 's/^-F //p' $(GSV_ROOT)/rtl/gsv.f)
export VERILOG_FILES     := $(foreach list,$(GSV_LISTS),\
                              $(addprefix $(GSV_ROOT)/rtl/$(dir $(list)),$(shell sed 's://.*::' $(GSV_ROOT)/rtl/$(list))))
export VERILOG_TOP_PARAMS = $(if $(filter 1,$(PNR_SIZED)),P $(PNR_P)) $(PNR_PARAMS)
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE           = $(GSV_ROOT)/pnr/gsv.sdc

# -----------------------------------------------------------------------------
# RAM macros of the RAM wrappers
# -----------------------------------------------------------------------------
# The file list holds simulation models of these macros, so they are named as
# black boxes to keep them out of the netlist.
GSV_MACROS                := fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_64x256 \
                             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export SYNTH_BLACKBOXES    = $(GSV_MACROS)
export ADDITIONAL_LEFS     = $(foreach macro,$(filter-out fakeregfile_128x64,$(GSV_MACROS)),$(PLATFORM_DIR)/lef/$(macro).lef) \
                             $(GSV_REGFILE_LEF)

# The 128-row register file is read from a copy whose M4 supply straps end as
# far from the pin column as those of the 64-row register file, because the
# platform's own ends them closer than the M4 end-of-line spacing. The macro
# has no layout of its own, so its abstract is all of its shape.
GSV_REGFILE_LEF           := $(WORK_HOME)/abstracts/fakeregfile_128x64.lef
GSV_REGFILE_STRAPS        := $(shell python3 $(GSV_ROOT)/pnr/regfile_abstract.py \
                               $(FLOW_HOME)/platforms/asap7/lef/fakeregfile_128x64.lef $(GSV_REGFILE_LEF))
ifneq ($(GSV_REGFILE_STRAPS),88)
  $(error register-file abstract not written: $(GSV_REGFILE_STRAPS))
endif
export ADDITIONAL_LIBS     = $(foreach macro,$(GSV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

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

# Hold is repaired with time in hand on the units below. The deframer writes
# 1,280 bits into 20 register files, whose write pins have a hold time of 50 ps
# at the fast corner, and its routed wires took up to 4.4 ps more than the
# estimate that the repair works from. The other units missed the hold of
# their output ports after routing, by up to 7.0 ps, because the extracted
# clock tree reaches their output registers earlier at the fast corner than
# the estimate after global routing (12.5 ps earlier in the inverse SDF stage
# of delay 1). Where 10 ps in hand was not enough, 20 ps is used.
GSV_HOLD_MARGIN_UNITS = cdc_deframer tr_elastic cdc_fft_sdf1 cdc_fft_cross1 \
                        cdc_fft_cross2
GSV_HOLD_MARGIN_WIDE_UNITS = cdc_fft_sdf2 cdc_fft_spatial2 cdc_fft_spatial1 \
                             cdc_ifft_spatial4 cdc_ifft_spatial2 \
                             cdc_ifft_spatial1 cdc_ifft_sdf2 cdc_ifft_sdf1 \
                             cdc_fft_cross3 cdc_ifft_cross0 cdc_ifft_cross1 \
                             cdc_ifft_cross2 cdc_fft_twiddle128 \
                             cdc_ifft_twiddle128 tr_farrow_mu tr_ted_front \
                             tr_ted_diag tr_ted_cross_i cpe_refine_sym
ifneq ($(filter $(PNR_UNIT),$(GSV_HOLD_MARGIN_UNITS)),)
  export HOLD_SLACK_MARGIN = 10
endif
ifneq ($(filter $(PNR_UNIT),$(GSV_HOLD_MARGIN_WIDE_UNITS)),)
  export HOLD_SLACK_MARGIN = 20
endif

# The delay lines of frame sync take 812 input bits straight to the write pins
# of 16 register files, and their hold repair needs more buffers than the
# flow's limit of 20 % of the instances allows.
ifeq ($(PNR_UNIT),fs_lines)
  export POST_CTS_TCL = $(GSV_ROOT)/pnr/hold_buffers.tcl
endif

# The forward span-2 and inverse span-1 spatial stages of the transform have
# 2,049 ports on 650 um2 of cells or less, and the detector front 2,525 ports
# on 946 um2, more than the edge of a core at 30 % has pin positions for.
ifneq ($(filter $(PNR_UNIT),cdc_fft_spatial2 cdc_ifft_spatial1 tr_ted_front),)
  export CORE_UTILIZATION = 25
endif
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*
