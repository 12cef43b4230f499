# =============================================================================
# pnr.mk : gatesyn netlist and laypnr layout of one unit
# =============================================================================

# make pnr PNR_UNIT=ctrl PNR_TOP=gsv_ctrl PNR_P=16
# make pnr PNR_UNIT=cdc_fft_sdf64 (a run of the layout-size lists, at P = 8)
PNR_UNIT   ?= ctrl
PNR_LIST   ?= syn/layout_units.txt syn/layout_stages.txt

# A unit named on the command line without a top takes top and parameters
# from its line of the lists, and P from its parameters.
ifeq ($(origin PNR_UNIT)$(PNR_TOP),command line)
  PNR_ENTRY := $(shell awk '$$1 == "$(PNR_UNIT)" { print $$2, $$3; exit }' $(PNR_LIST))
  ifeq ($(PNR_ENTRY),)
    $(error no line $(PNR_UNIT) in $(PNR_LIST))
  endif
  pnr_comma  := ,
  pnr_assign := $(subst $(pnr_comma), ,$(filter-out -,$(word 2,$(PNR_ENTRY))))
  PNR_TOP    := $(word 1,$(PNR_ENTRY))
  PNR_PARAMS := $(subst =, ,$(pnr_assign))
  PNR_SIZED  := 0
  PNR_P      := $(or $(patsubst P=%,%,$(filter P=%,$(pnr_assign))),8)
endif

PNR_TOP    ?= gsv_ctrl
PNR_P      ?= 16
PNR_PARAMS ?=
PNR_SIZED  ?= 1
PNR_CORES  ?= 2
LAYPNR     ?= $(shell command -v laypnr)

PNR_NICK    = $(PNR_UNIT)_p$(PNR_P)
PNR_WORK    = $(abspath build/pnr)
PNR_OBJECTS = $(PNR_WORK)/objects/asap7/$(PNR_NICK)/base
PNR_NETLIST = $(PNR_WORK)/netlist/$(PNR_NICK).v
PNR_SUMMARY = $(PNR_WORK)/$(PNR_NICK).summary
# eqcheck refuses inputs in its working folder, so they lie one folder below
PNR_EQ      = $(PNR_WORK)/eqcheck/$(PNR_NICK)

PNR_FLOW    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(abspath pnr/config.mk) WORK_HOME=$(PNR_WORK) \
              OPENROAD_EXE=$(LAYPNR) PNR_TOOL=laypnr NUM_CORES=$(PNR_CORES) \
              PNR_UNIT=$(PNR_UNIT) PNR_TOP=$(PNR_TOP) PNR_P=$(PNR_P) PNR_PARAMS='$(PNR_PARAMS)' \
              PNR_SIZED=$(PNR_SIZED)

.PHONY: pnr-netlist pnr-layout pnr-report pnr-equiv pnr-clean

# -----------------------------------------------------------------------------
# Netlist from the variables of the flow, slow corner
# -----------------------------------------------------------------------------
pnr-netlist:
	@command -v gatesyn >/dev/null || { echo "missing tool: gatesyn"; exit 1; }
	@mkdir -p $(dir $(PNR_NETLIST)) $(PNR_EQ)/work
	$(PNR_FLOW) vars
	bash -c 'set -e; source $(PNR_OBJECTS)/vars.sh; export PNR_TOOL=laypnr; \
	  export SYNTH_GATESYN_STAGES=$(PNR_EQ)/work/stages; \
	  mkdir -p $$RESULTS_DIR $$REPORTS_DIR $$LOG_DIR; \
	  gatesyn --orfs -o $(PNR_NETLIST) > $$LOG_DIR/gatesyn.log 2>&1 \
	    || { tail -20 $$LOG_DIR/gatesyn.log; exit 1; }; \
	  gatesyn --orfs -ref $(PNR_EQ)/work/reference.v > $$LOG_DIR/gatesyn_reference.log 2>&1 \
	    || { tail -20 $$LOG_DIR/gatesyn_reference.log; exit 1; }; \
	  grep "FLOW-040" $$LOG_DIR/gatesyn.log'

# -----------------------------------------------------------------------------
# Stock flow on laypnr from the netlist to GDS
# -----------------------------------------------------------------------------
pnr-layout:
	@test -n "$(LAYPNR)" || { echo "missing tool: laypnr"; exit 1; }
	$(PNR_FLOW) SYNTH_NETLIST_FILES=$(PNR_NETLIST) finish

# -----------------------------------------------------------------------------
# Wires, route DRC and slack at both corners
# -----------------------------------------------------------------------------
pnr-report:
	bash -c 'set -eo pipefail; source $(PNR_OBJECTS)/vars.sh; \
	  $(LAYPNR) -exit $(abspath pnr/corners.tcl) > $$REPORTS_DIR/corners.rpt 2>&1 \
	    || { tail -20 $$REPORTS_DIR/corners.rpt; exit 1; }; \
	  python3 $(abspath tools/pnr_report.py) $$REPORTS_DIR $$LOG_DIR $(PNR_NETLIST) | tee $(PNR_SUMMARY)'

# -----------------------------------------------------------------------------
# Routed netlist against the RTL, slow-corner cells
# -----------------------------------------------------------------------------
pnr-equiv:
	@command -v eqcheck >/dev/null || { echo "missing tool: eqcheck"; exit 1; }
	bash -c 'set -e; source $(PNR_OBJECTS)/vars.sh; cd $(PNR_EQ); \
	  cp $$RESULTS_DIR/6_final.v work/routed.v; \
	  { echo "input_paths:"; \
	    echo "  - [work/reference.v, work/reference.v.boxes]"; \
	    echo "  - [work/routed.v, work/reference.v.boxes]"; \
	    echo "verilog_design1_top: $(PNR_TOP)"; \
	    echo "verilog_design2_top: $(PNR_TOP)"; \
	    echo "liberty_files: [$$(echo $$WC_LIB_FILES | sed "s/ /, /g")]"; \
	    echo "mode: replace"; \
	    echo "golden_x: free"; \
	    echo "coarse_cells: true"; \
	    echo "clock: [i_clk]"; \
	    echo "hints: [work/stages]"; \
	    echo "budget_wall_s: 1800"; } > job.yaml; \
	  eqcheck --config job.yaml > eqcheck.log 2>&1 || { tail -5 eqcheck.log; exit 1; }; \
	  grep "Verdict" eqcheck.log | tee -a $(PNR_SUMMARY)'

pnr-clean:
	rm -rf $(PNR_WORK)/*/asap7/$(PNR_NICK) $(PNR_NETLIST) $(PNR_SUMMARY) $(PNR_EQ)
