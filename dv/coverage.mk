# =============================================================================
# coverage.mk : line and cover point coverage of the top-level tests
# =============================================================================

PYTHON         ?= python3
COVERAGE_TESTS ?= smoke end_to_end_repair loops_and_pauses resets_mid_operation \
                  rrf_random_start abort_and_commands
COVERAGE_MIN   ?= 90

.PHONY: coverage coverage-run coverage-report

# COVERAGE_TESTS=all runs every top-level test
coverage: coverage-run
	$(PYTHON) dv/coverage/report.py report --target $(COVERAGE_MIN)

coverage-run:
	+$(PYTHON) dv/coverage/report.py run $(COVERAGE_TESTS)

coverage-report:
	$(PYTHON) dv/coverage/report.py report --target $(COVERAGE_MIN)
