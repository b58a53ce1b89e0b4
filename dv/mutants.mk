# =============================================================================
# mutants.mk : mutant runs against the table
# =============================================================================

PYTHON       ?= python3
MUTANT_JOBS  ?= 3

.PHONY: mutants mutants-ci

mutants:
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS)

# rows with a kill on record, rerun on every landing
MUTANTS_CI := M02 M09 M26 M29

mutants-ci:
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS) --no-baseline $(MUTANTS_CI)
