# =============================================================================
# tests.mk : top-level testbench targets
# =============================================================================

PYTHON      ?= python3
TOP_TESTS   := dv/tests/test_top.py dv/tests/test_diag.py dv/tests/test_fuse.py \
               dv/tests/test_tap.py dv/tests/test_power_on.py dv/tests/test_sram_model.py \
               dv/tests/test_sequencer.py dv/tests/test_chain_remap.py \
               dv/tests/test_chain_timing.py

.PHONY: test-top test-top-smoke test-power-on test-load

test-top:
	$(PYTHON) -m pytest -q $(TOP_TESTS)

test-top-smoke:
	$(PYTHON) -m pytest -q "dv/tests/test_top.py::test_top[smoke]"

test-power-on:
	$(PYTHON) -m pytest -q dv/tests/test_power_on.py

# sweep build with its SRAM models, outside the regression; with pytest-xdist
# both files share the model build and the job slots
LOAD_WORKERS = $(shell $(PYTHON) -c "import xdist" > /dev/null 2>&1 && \
                 echo "-n 2 --dist loadfile")

test-load:
	HMB_LOAD_TESTS=1 $(PYTHON) -m pytest -q -s $(LOAD_WORKERS) --durations=0 \
	  dv/tests/test_pairs.py dv/tests/test_fuse_cut.py
