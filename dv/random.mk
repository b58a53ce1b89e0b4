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

# SOAK_SEEDS seeds from SOAK_FIRST, one simulator per job slot; fails on
# any failing seed
soak:
	+$(PYTHON) dv/tests/test_random.py $(SOAK_FIRST) $(SOAK_SEEDS)
