# =============================================================================
# mutants.mk : mutant runs against the table
# =============================================================================

PYTHON       ?= python3
MUTANT_JOBS  ?= 3

.PHONY: mutants mutants-ci

# every row of the table, each a deliberate test bug against its own test
mutants:
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS)

# rows with a kill on record in dv/mutants/results.rst
MUTANTS_CI := M02 M05 M08 M09 M10 M13 M14 M16 M20 M26 M29

mutants-ci:
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS) $(MUTANTS_CI)
