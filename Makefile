# =============================================================================
# Makefile : lint, test and structural checks
# =============================================================================

include tools/tools.mk
include tools/pnr.mk
include tools/gate.mk
include mk/signoff.mk

BUILD    := build
FILELIST := rtl/gsv.f
TOP      := gsv_top
SIZES    := 16 128
T        ?= *
LISTS    ?=

.PHONY: all lint lint-verilator lint-slang test elab ber ber-plus eqgap fs-sweep slip-run synth pnr gate gate-run \
        mutants mutants-all clean \
        $(foreach p,$(SIZES),lint-verilator-$(p) lint-slang-$(p) elab-$(p))

all: lint test elab

# -----------------------------------------------------------------------------
# Lint, every shipped build
# -----------------------------------------------------------------------------
# One target per tool and size, so that make -j runs them side by side. The
# P = 128 Verilator lint is the longest step and should start first.
lint: lint-verilator lint-slang

lint-verilator: $(addprefix lint-verilator-,$(SIZES))

lint-slang: $(addprefix lint-slang-,$(SIZES))

$(addprefix lint-verilator-,$(SIZES)): lint-verilator-%:
	@echo "verilator -Wall P=$*"
	@verilator --lint-only -Wall --timing rtl/waivers.vlt -F $(FILELIST) --top-module $(TOP) -GP=$*

$(addprefix lint-slang-,$(SIZES)): lint-slang-%:
	@echo "slang P=$*"
	@slang --quiet -F $(FILELIST) --top $(TOP) -G P=$*

# -----------------------------------------------------------------------------
# Unit and top-level tests
# -----------------------------------------------------------------------------
# LISTS adds further lists in the same form, such as the CI checks
test:
	python3 dv/run_tests.py $(addprefix --list ,$(LISTS)) '$(T)'

# -----------------------------------------------------------------------------
# RTL BER against the model at BER 1e-2, impairment corner (outside test)
# -----------------------------------------------------------------------------
# The plus-corner sub-case runs after the impairment corner and reports its own
# gap, but only the impairment corner sets the exit status. Each corner also
# reports its gap to the receiver's own chain at P = 16, which does not set it.
ber:
	@python3 dv/tb/run_top.py ber --seed 1; status=$$?; \
	  $(MAKE) --no-print-directory ber-plus; exit $$status

ber-plus:
	python3 dv/tb/run_top.py ber dv/tests/cases/top_ber_plus.json --seed 1

# -----------------------------------------------------------------------------
# Frame-sync slip repair over many seeds (outside test)
# -----------------------------------------------------------------------------
FS_SWEEP_SEEDS ?= 200

fs-sweep:
	python3 dv/unit/back/sweep.py --case slipnf9 --p 16 --seeds $(FS_SWEEP_SEEDS) -j 2

# -----------------------------------------------------------------------------
# Slips over 4 million decoded symbols at the impairment corner (outside test)
# -----------------------------------------------------------------------------
# The SNR is the model's BER 1e-2 point of the corner as make ber measures it.
# Each part acquires from reset and decodes its share. SLIP_RUN_COLLECT=1 reads
# the parts of an earlier run again without simulating, SLIP_RUN_PROBE=1
# dumps the unit output streams of each part, and SLIP_RUN_INJECT=1 adds slips
# to each part's own decisions to show what the span finder reports.
SLIP_RUN_SNR     ?= 11.92
SLIP_RUN_SYMBOLS ?= 4000000
SLIP_RUN_PARTS   ?= 40
SLIP_RUN_SEED    ?= 101
SLIP_RUN_JOBS    ?= 2

slip-run:
	python3 dv/tb/run_top.py slip-run --seed $(SLIP_RUN_SEED) --snr $(SLIP_RUN_SNR) \
	  --symbols $(SLIP_RUN_SYMBOLS) --parts $(SLIP_RUN_PARTS) -j $(SLIP_RUN_JOBS) $(if $(SLIP_RUN_COLLECT),--collect) \
	  $(if $(SLIP_RUN_PROBE),--probe) $(if $(SLIP_RUN_INJECT),--inject)

# -----------------------------------------------------------------------------
# MIMO output against the aligned model equalizer (outside test)
# -----------------------------------------------------------------------------
# Every top-level link case at P = 16, then the clean link and the corner at
# P = 128, one at a time. The P = 16 cases run two at a time, EQGAP_J sets
# another number, and an empty list skips its size. EQGAP_SIM=0 analyses the
# runs already in build/.
EQGAP_CASES ?= $(sort $(wildcard dv/tests/cases/top_*.json))
EQGAP_P128  ?= dv/tests/cases/top_clean.json dv/tests/cases/top_edge_plus.json
EQGAP_J     ?= 2
EQGAP_SIM   ?= 1
EQGAP_OPTS  := $(if $(filter 0,$(EQGAP_SIM)),--no-sim)

eqgap:
	@status=0; \
	  $(if $(EQGAP_CASES),python3 dv/tb/stage_error.py -p 16 -j $(EQGAP_J) $(EQGAP_OPTS) --eqgap $(EQGAP_CASES) || status=1;) \
	  $(if $(EQGAP_P128),python3 dv/tb/stage_error.py -p 128 -j 1 $(EQGAP_OPTS) --eqgap $(EQGAP_P128) || status=1;) \
	  exit $$status

# -----------------------------------------------------------------------------
# Structural checks: latches, loops, undriven and multiply driven nets
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(SIZES))

$(addprefix elab-,$(SIZES)): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "structural check P=$*"
	@$(ELAB_CMD) --top $(TOP) -G P=$* -F $(FILELIST) > $(BUILD)/elab/p$*.log 2>&1 \
	  || { tail -40 $(BUILD)/elab/p$*.log; exit 1; }

# -----------------------------------------------------------------------------
# Synthesis of the shipped size, unit by unit, ASAP7 slow corner
# -----------------------------------------------------------------------------
# SYNTH_UNITS=syn/layout_units.txt gives the cell counts at the layout size
SYNTH_UNITS ?= syn/units.txt
SYNTH_OUT   ?= $(BUILD)/$(if $(filter syn/units.txt,$(SYNTH_UNITS)),synth,synth_$(basename $(notdir $(SYNTH_UNITS))))

synth:
	@mkdir -p $(SYNTH_OUT)
	@$(SYNTH_CMD) $(SYNTH_UNITS) --out $(SYNTH_OUT) --sdc syn/gsv.sdc --filelist $(FILELIST) \
	  $(SYNTH_LIBS)

# -----------------------------------------------------------------------------
# Layout of one unit at a reduced size, ASAP7 slow and fast corners
# -----------------------------------------------------------------------------
pnr: pnr-netlist pnr-layout pnr-report pnr-equiv

# -----------------------------------------------------------------------------
# Netlist of one unit (GATE_UNIT, control by default) at P = 16 in top_clean, outside CI
# -----------------------------------------------------------------------------
gate: gate-netlist
	$(MAKE) --no-print-directory gate-run

gate-run:
	python3 dv/tb/run_top.py case dv/tests/cases/top_clean.json --seed 1 -p $(GATE_P) --gate $(GATE_NETLIST)

# -----------------------------------------------------------------------------
# Mutants: rows whose unit has joined CI, or every row
# -----------------------------------------------------------------------------
mutants:
	python3 dv/mutants/run.py

mutants-all:
	python3 dv/mutants/run.py --all

clean:
	rm -rf $(BUILD)
