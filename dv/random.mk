# =============================================================================
# random.mk : random regression, soak and fail stress targets
# =============================================================================

PYTHON     ?= python3
SOAK_SEEDS ?= 32
SOAK_FIRST ?= 101

.PHONY: test-random test-stress soak

test-random:
	$(PYTHON) -m pytest -q dv/tests/test_random.py

test-stress:
	$(PYTHON) -m pytest -q dv/tests/test_stress.py

# SOAK_SEEDS seeds from SOAK_FIRST, one simulator per job slot, failing on
# any failing seed. The recipe holds make's own slot, so make -jN runs N - 1
# seeds at once. Without -j the runner makes HMB_JOBS slots of its own.
soak:
	+$(PYTHON) dv/tests/test_random.py $(SOAK_FIRST) $(SOAK_SEEDS)
