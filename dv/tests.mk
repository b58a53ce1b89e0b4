# =============================================================================
# tests.mk : top-level testbench targets
# =============================================================================

PYTHON      ?= python3
TOP_TESTS   := dv/tests/test_top.py dv/tests/test_diag.py dv/tests/test_fuse.py \
               dv/tests/test_tap.py dv/tests/test_power_on.py dv/tests/test_sram_model.py

.PHONY: test-top test-top-smoke test-power-on

test-top:
	$(PYTHON) -m pytest -q $(TOP_TESTS)

test-top-smoke:
	$(PYTHON) -m pytest -q "dv/tests/test_top.py::test_top[smoke]"

test-power-on:
	$(PYTHON) -m pytest -q dv/tests/test_power_on.py
