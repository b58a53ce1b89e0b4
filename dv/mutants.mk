# =============================================================================
# mutants.mk : mutant runs against the table
# =============================================================================

PYTHON       ?= python3
MUTANT_JOBS  ?= 2

.PHONY: mutants mutants-ci mutants-proofs

# every row of the table, each a deliberate test bug against its own test
mutants:
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS)

# rows with a kill on record in dv/mutants/results.rst, each against the test
# named in its row (a unit bench where one kills it)
MUTANTS_CI := M02 M03 M05 M06 M07 M08 M09 M10 M13 M15 M16 M20 M21 M22 M23 M24 \
              M25 M26 M28 M29 M30 M31 M32 M33 M34 M37 M38 M39 M40

mutants-ci:
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS) $(MUTANTS_CI)

# survivors with an eqy script, proved without running their tests
MUTANT_PROOFS := M04 M17 M18 M19 M36 M47

mutants-proofs:
	$(PYTHON) dv/mutants/run.py --prove $(MUTANT_PROOFS)
