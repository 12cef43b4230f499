# =============================================================================
# gate.mk : control netlist and cell models for the gate-level run
# =============================================================================

GATE_P       ?= 16
GATE_NETLIST  = $(PNR_WORK)/netlist/ctrl_p$(GATE_P).v

# Cell models of the kit, with the empty fill and tap cells
GATE_CELL_DIR         = $(ASAP7_DIR)/verilog/stdcell
export GSV_GATE_CELLS ?= $(sort $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v)) $(GATE_CELL_DIR)/empty.v
# Zero-delay run, so the cells' timing checks stay out
export GSV_SIM_GATE   ?= -nospecify

.PHONY: gate-netlist

# -----------------------------------------------------------------------------
# Synthesized control unit, slow corner
# -----------------------------------------------------------------------------
gate-netlist:
	$(MAKE) --no-print-directory pnr-netlist PNR_UNIT=ctrl PNR_TOP=gsv_ctrl PNR_P=$(GATE_P) PNR_PARAMS= PNR_SIZED=1
