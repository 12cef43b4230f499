# =============================================================================
# gate.mk : unit netlist and cell models for the gate-level run
# =============================================================================

# make gate GATE_UNIT=tr_loop
GATE_P       ?= 16
GATE_UNIT    ?= ctrl
GATE_NETLIST  = $(PNR_WORK)/netlist/$(GATE_UNIT)_p$(GATE_P).v
# The test driver reads the unit from here, as gate-run passes only the netlist
export GSV_GATE_UNIT = $(GATE_UNIT)

# Module and parameters of each unit at P = 16, as its parent passes them
GATE_TOP_ctrl      = gsv_ctrl
GATE_PARAMS_ctrl   =
GATE_TOP_tr_loop   = gsv_tr_loop
GATE_PARAMS_tr_loop = ANGLE_W 12 DET_W 16 WIN 8 DET_AGE 30 CORR_LAT 3
GATE_TOP_out       = gsv_out
GATE_PARAMS_out    =

# Cell models of the kit, with the empty fill and tap cells
GATE_CELL_DIR         = $(ASAP7_DIR)/verilog/stdcell
export GSV_GATE_CELLS ?= $(sort $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v)) $(GATE_CELL_DIR)/empty.v
# Zero-delay run, so the cells' timing checks stay out
export GSV_SIM_GATE   ?= -nospecify

.PHONY: gate-netlist

# -----------------------------------------------------------------------------
# Synthesized unit, slow corner
# -----------------------------------------------------------------------------
gate-netlist:
	@test -n "$(GATE_TOP_$(GATE_UNIT))" || { echo "no gate-level unit $(GATE_UNIT)"; exit 1; }
	$(MAKE) --no-print-directory pnr-netlist PNR_UNIT=$(GATE_UNIT) PNR_TOP=$(GATE_TOP_$(GATE_UNIT)) \
	  PNR_P=$(GATE_P) PNR_PARAMS='$(GATE_PARAMS_$(GATE_UNIT))' PNR_SIZED=1
