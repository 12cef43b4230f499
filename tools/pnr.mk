# =============================================================================
# pnr.mk : gatesyn netlist and laypnr layout of one unit
# =============================================================================

# make pnr PNR_UNIT=ctrl PNR_TOP=gsv_ctrl PNR_P=16
PNR_UNIT   ?= ctrl
PNR_TOP    ?= gsv_ctrl
PNR_P      ?= 16
PNR_PARAMS ?=
PNR_CORES  ?= 2
LAYPNR     ?= $(shell command -v laypnr)

PNR_NICK    = $(PNR_UNIT)_p$(PNR_P)
PNR_WORK    = $(abspath build/pnr)
PNR_OBJECTS = $(PNR_WORK)/objects/asap7/$(PNR_NICK)/base
PNR_NETLIST = $(PNR_WORK)/netlist/$(PNR_NICK).v
PNR_SUMMARY = $(PNR_WORK)/$(PNR_NICK).summary

PNR_FLOW    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(abspath pnr/config.mk) WORK_HOME=$(PNR_WORK) \
              OPENROAD_EXE=$(LAYPNR) PNR_TOOL=laypnr NUM_CORES=$(PNR_CORES) \
              PNR_UNIT=$(PNR_UNIT) PNR_TOP=$(PNR_TOP) PNR_P=$(PNR_P) PNR_PARAMS='$(PNR_PARAMS)'

.PHONY: pnr-netlist pnr-layout pnr-report pnr-clean

# -----------------------------------------------------------------------------
# Netlist from the variables of the flow, slow corner
# -----------------------------------------------------------------------------
pnr-netlist:
	@command -v gatesyn >/dev/null || { echo "missing tool: gatesyn"; exit 1; }
	@mkdir -p $(dir $(PNR_NETLIST))
	$(PNR_FLOW) vars
	bash -c 'set -e; source $(PNR_OBJECTS)/vars.sh; export PNR_TOOL=laypnr; \
	  mkdir -p $$RESULTS_DIR $$REPORTS_DIR $$LOG_DIR; \
	  gatesyn --orfs -o $(PNR_NETLIST) > $$LOG_DIR/gatesyn.log 2>&1 \
	    || { tail -20 $$LOG_DIR/gatesyn.log; exit 1; }; \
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
	bash -c 'set -e; source $(PNR_OBJECTS)/vars.sh; \
	  $(LAYPNR) -exit $(abspath pnr/corners.tcl) > $$REPORTS_DIR/corners.rpt 2>&1 \
	    || { tail -20 $$REPORTS_DIR/corners.rpt; exit 1; }; \
	  python3 $(abspath tools/pnr_report.py) $$REPORTS_DIR $$LOG_DIR $(PNR_NETLIST) | tee $(PNR_SUMMARY)'

pnr-clean:
	rm -rf $(PNR_WORK)/*/asap7/$(PNR_NICK) $(PNR_NETLIST) $(PNR_SUMMARY)
