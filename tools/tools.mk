# =============================================================================
# tools.mk : commands of the team's simulator and synthesis tool
# =============================================================================

# Simulator: compile and run in one call, exit 1 on $error or a failed assertion.
# The build takes as many threads as the regression runner grants the test
# ({cores}, filled in by dv/sim.py); unbounded, it takes every core and most
# of its processor time is lost to contention when tests run side by side.
export GSV_SIM          ?= poppy sim --build-threads {cores}
# Random two-state start for one module, {seed} and {module} filled in by dv/sim.py
export GSV_SIM_RANDINIT ?= --two-state=random:{seed} --two-state-module {module}

# Structural check for latches, loops, undriven and multiply driven nets
ELAB_CMD = gatesyn lint --rules chip --no-latches

.PHONY: tool-check
tool-check:
	@command -v poppy   >/dev/null || { echo "missing tool: poppy";   exit 1; }
	@command -v gatesyn >/dev/null || { echo "missing tool: gatesyn"; exit 1; }

# -----------------------------------------------------------------------------
# Synthesis: ASAP7 slow corner, RVT cells, macros of the RAM wrappers last
# -----------------------------------------------------------------------------
ASAP7_DIR     ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB     := $(ASAP7_DIR)/lib/NLDM
SYNTH_CELLS   := $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACROS  := $(foreach m,fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_64x256 \
                   fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46,$(ASAP7_LIB)/$(m).lib)
SYNTH_LEFS    := $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
                 $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
SYNTH_LIBS    := $(SYNTH_CELLS) $(SYNTH_MACROS) $(SYNTH_LEFS)

# One unit at a time by default, so a run fits a 2-core, 24 GiB machine
SYNTH_JOBS    ?= 1
SYNTH_THREADS ?= 2
SYNTH_ONLY    ?= *
SYNTH_TIMEOUT ?= 1200
SYNTH_MEM_GB  ?= 10
# SYNTH_COLLECT=1 reads the reports of earlier runs again without synthesizing
SYNTH_COLLECT ?=
SYNTH_CMD      = python3 tools/synth.py --jobs $(SYNTH_JOBS) --threads $(SYNTH_THREADS) --only '$(SYNTH_ONLY)' \
                 --timeout $(SYNTH_TIMEOUT) --memory-gb $(SYNTH_MEM_GB) $(if $(SYNTH_COLLECT),--collect)
