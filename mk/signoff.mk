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
coverage:
	python3 dv/coverage/run.py -j $(SIGNOFF_JOBS)
