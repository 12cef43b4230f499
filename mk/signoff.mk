# =============================================================================
# signoff.mk : formal proofs and line and branch coverage
# =============================================================================

.PHONY: formal coverage

# Proofs are heavy, so two run at a time
SIGNOFF_JOBS ?= 2

# -----------------------------------------------------------------------------
# Proofs and their properties in the simulator
# -----------------------------------------------------------------------------
formal:
	python3 dv/run_tests.py -j $(SIGNOFF_JOBS) 'formal_*'
	python3 dv/run_tests.py -j $(SIGNOFF_JOBS) '*_proof'

# -----------------------------------------------------------------------------
# Line and branch coverage of the unit tests in Verilator
# -----------------------------------------------------------------------------
# In the regression queue the runner grants the job its cores in GSV_CORES
COVERAGE_JOBS ?= $(or $(GSV_CORES),$(SIGNOFF_JOBS))
COVERAGE_ARGS ?=

coverage:
	python3 dv/coverage/run.py -j $(COVERAGE_JOBS) $(COVERAGE_ARGS)
