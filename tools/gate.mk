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

# Control modules that stand for the units too large to run whole
GATE_TOP_fs_search      = gsv_fs_search
GATE_PARAMS_fs_search   =
GATE_TOP_cdc_coef       = gsv_cdc_coef
GATE_PARAMS_cdc_coef    =
GATE_TOP_cdc_framer     = gsv_cdc_framer
GATE_PARAMS_cdc_framer  =
GATE_TOP_cdc_deframer   = gsv_cdc_deframer
GATE_PARAMS_cdc_deframer =
GATE_TOP_cdc_scan       = gsv_cdc_scan
GATE_PARAMS_cdc_scan    =
GATE_TOP_adapt_recover  = gsv_adapt_recover
GATE_PARAMS_adapt_recover =
GATE_TOP_adapt_update   = gsv_adapt_update
GATE_PARAMS_adapt_update =
GATE_TOP_mon_snap       = gsv_mon_snap
GATE_PARAMS_mon_snap    =
GATE_TOP_tr_elastic     = gsv_tr_elastic
GATE_PARAMS_tr_elastic  = W 42
GATE_TOP_foe_est        = gsv_foe_est
GATE_PARAMS_foe_est     =
GATE_TOP_cpe_tracker    = gsv_cpe_tracker
GATE_PARAMS_cpe_tracker =
GATE_TOP_fe_agc         = gsv_fe_agc
GATE_PARAMS_fe_agc      =
GATE_TOP_demap          = gsv_demap
GATE_PARAMS_demap       =

# A unit whose netlist gatesyn --orfs refuses can take it from the synthesis
# run instead, with GATE_SYNTH_name = 1. No unit needs it at present.
GATE_SYNTH_OUT          = $(abspath build/gate_synth)/$(GATE_UNIT)_p$(GATE_P)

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
ifeq ($(GATE_SYNTH_$(GATE_UNIT)),1)
	@mkdir -p $(GATE_SYNTH_OUT) $(dir $(GATE_NETLIST))
	@echo "$(GATE_PARAMS_$(GATE_UNIT))" | awk '{ printf "$(GATE_UNIT) $(GATE_TOP_$(GATE_UNIT)) P=$(GATE_P)"; \
	  for (i = 1; i < NF; i += 2) printf ",%s=%s", $$i, $$(i + 1); print " - gate" }' > $(GATE_SYNTH_OUT)/units.txt
	$(SYNTH_CMD) $(GATE_SYNTH_OUT)/units.txt --out $(GATE_SYNTH_OUT) --sdc syn/gsv.sdc --filelist rtl/gsv.f \
	  $(SYNTH_LIBS)
	cp $(GATE_SYNTH_OUT)/$(GATE_UNIT)/netlist.v $(GATE_NETLIST)
else
	$(MAKE) --no-print-directory pnr-netlist PNR_UNIT=$(GATE_UNIT) PNR_TOP=$(GATE_TOP_$(GATE_UNIT)) \
	  PNR_P=$(GATE_P) PNR_PARAMS='$(GATE_PARAMS_$(GATE_UNIT))' PNR_SIZED=1
endif
