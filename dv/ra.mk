# =============================================================================
# ra.mk : RA1 and RA2 unit bench targets
# =============================================================================

PYTHON ?= python3

.PHONY: test-ra test-model nrr

test-ra:
	$(PYTHON) -m pytest -q dv/units/ra/test_ra.py

test-model:
	$(PYTHON) -m pytest -q dv/model/test_model.py

# normalized repair rate over the workload maps, fails below the target
nrr:
	$(PYTHON) -m pytest -q -s dv/units/ra/test_ra.py -k nrr
	@cat $${HMB_BUILD:-build}/ra/nrr.txt
