# =============================================================================
# mutants.mk : mutant runs against the table
# =============================================================================

PYTHON       ?= python3
BUILD_DIR    ?= build
MUTANT_JOBS  ?= 2
MUTANT_RUN    = HMB_BUILD=$(abspath $(BUILD_DIR)) $(PYTHON) dv/mutants/run.py

.PHONY: mutants mutants-text mutants-proofs

# -----------------------------------------------------------------------------
# Whole table
# -----------------------------------------------------------------------------
# Rows behind the runtime selector share one build per test model
mutants:
	$(MUTANT_RUN) -j $(MUTANT_JOBS)

# every row in a copy of its own, to compare with the switched run
mutants-text:
	$(MUTANT_RUN) -j $(MUTANT_JOBS) --text

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
# survivors with an eqy script, proved without running their tests
MUTANT_PROOFS := M04 M17 M18 M19 M36 M47 M51 M53

mutants-proofs:
	$(MUTANT_RUN) --prove $(MUTANT_PROOFS)
