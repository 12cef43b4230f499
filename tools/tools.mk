# =============================================================================
# tools.mk : commands of the team's simulator and synthesis tool
# =============================================================================

# Simulator: compile and run in one call, exit 1 on $error or a failed assertion
export GSV_SIM          ?= poppy sim
# Random two-state start for one module, {seed} and {module} filled in by dv/sim.py
export GSV_SIM_RANDINIT ?= --two-state=random:{seed} --two-state-module {module}

# Structural check for latches, loops, undriven and multiply driven nets
ELAB_CMD = gatesyn lint --rules chip --no-latches

.PHONY: tool-check
tool-check:
	@command -v poppy   >/dev/null || { echo "missing tool: poppy";   exit 1; }
	@command -v gatesyn >/dev/null || { echo "missing tool: gatesyn"; exit 1; }
