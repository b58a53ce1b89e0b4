# =============================================================================
# mutants.mk : mutant runs against the table
# =============================================================================

PYTHON         ?= python3
BUILD_DIR      ?= build
MUTANT_JOBS    ?= 2
# A row's wall-clock limit also counts its wait for a job slot, which on two
# CPUs can last as long as the longest regression test beside it.
MUTANT_TIMEOUT ?= 3600
MUTANT_RUN      = HMB_BUILD=$(abspath $(BUILD_DIR)) $(PYTHON) dv/mutants/run.py

.PHONY: mutants mutants-kills mutants-text mutants-proofs

# -----------------------------------------------------------------------------
# Whole table
# -----------------------------------------------------------------------------
# Rows behind the runtime selector share one build per test model
mutants:
	$(MUTANT_RUN) -j $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)

# the rows with a kill on record, run by CI; the proofs and the waived row
# stay with the whole table
mutants-kills:
	$(MUTANT_RUN) -j $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --kills

# every row in a copy of its own, to compare with the switched run
mutants-text:
	$(MUTANT_RUN) -j $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --text

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
# survivors with an eqy script, proved without running their tests
MUTANT_PROOFS := M04 M17 M18 M19 M36 M47 M51 M53 M71 M78 M86 M88

mutants-proofs:
	$(MUTANT_RUN) --prove $(MUTANT_PROOFS)
