# =============================================================================
# coverage.mk : line, branch and cover point coverage of the top-level tests
# =============================================================================

PYTHON         ?= python3
COVERAGE_TESTS ?= all
COVERAGE_MIN   ?= 90

.PHONY: coverage coverage-run coverage-report

# A failed run, or lines or branch arms below COVERAGE_MIN, fail the target.
coverage:
	+$(PYTHON) dv/coverage/report.py all $(COVERAGE_TESTS) --target $(COVERAGE_MIN)

coverage-run:
	+$(PYTHON) dv/coverage/report.py run $(COVERAGE_TESTS)

coverage-report:
	$(PYTHON) dv/coverage/report.py report --target $(COVERAGE_MIN)
