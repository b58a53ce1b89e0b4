# =============================================================================
# mutants.mk : mutant runs against the table
# =============================================================================

PYTHON       ?= python3
MUTANT_JOBS  ?= 3

.PHONY: mutants

mutants:
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS)
