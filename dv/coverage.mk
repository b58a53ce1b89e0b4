# =============================================================================
# coverage.mk : line, branch and cover point report of the top-level tests
# =============================================================================

PYTHON       ?= python3
COVERAGE_MIN ?= 90

.PHONY: coverage

# Merges the data that the top-level tests of the last make test wrote. A
# missing or failed run, or lines or branch arms below COVERAGE_MIN, fail it.
coverage:
	$(PYTHON) dv/coverage/report.py --target $(COVERAGE_MIN)
