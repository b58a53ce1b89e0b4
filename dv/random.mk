# =============================================================================
# random.mk : random regression, soak and fail stress targets
# =============================================================================

PYTHON     ?= python3
BUILD_DIR  ?= build
HMB_JOBS   ?= $(shell nproc)
SOAK_SEEDS ?= 32
SOAK_FIRST ?= 101

SOAK_BUILD  = $(abspath $(BUILD_DIR))
SOAK_LOGS   = $(SOAK_BUILD)/soak
SOAK_LIST  := $(shell seq $(SOAK_FIRST) $$(($(SOAK_FIRST) + $(SOAK_SEEDS) - 1)))
SOAK_RUNS  := $(addprefix soak-seed-,$(SOAK_LIST))

.PHONY: test-random test-stress soak soak-model $(SOAK_RUNS)

test-random:
	$(PYTHON) -m pytest -q dv/tests/test_random.py

test-stress:
	$(PYTHON) -m pytest -q dv/tests/test_stress.py

# -----------------------------------------------------------------------------
# Soak
# -----------------------------------------------------------------------------
# Every seed is a target of its own, so make -jN runs N seeds at once. A make
# without -j calls itself with HMB_JOBS jobs.
ifeq ($(filter -j%,$(MAKEFLAGS)),)
soak:
	+$(MAKE) --no-print-directory -j$(HMB_JOBS) soak
else
soak: $(SOAK_RUNS)
	@failed=0; \
	for seed in $(SOAK_LIST); do \
	  if ! grep -q "^SOAK seed=$$seed passed" $(SOAK_LOGS)/seed_$$seed.log 2> /dev/null; then \
	    echo "SOAK seed=$$seed failed, see $(SOAK_LOGS)/seed_$$seed.log"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "SOAK seeds=$(words $(SOAK_LIST)) failed=$$failed"; \
	test $$failed -eq 0
endif

# A seed count of zero builds the model and runs nothing.
soak-model:
	+@mkdir -p $(SOAK_LOGS) && \
	  HMB_BUILD=$(SOAK_BUILD) $(PYTHON) dv/tests/test_random.py $(SOAK_FIRST) 0 \
	  > $(SOAK_LOGS)/model.log 2>&1 || { tail -30 $(SOAK_LOGS)/model.log; exit 1; }

# The simulator of a seed runs on the recipe's own job slot. The runner is
# kept away from make's job server, because a slot taken from it there
# would deadlock once every slot holds a seed.
$(SOAK_RUNS): soak-seed-%: soak-model
	@MAKEFLAGS= HMB_JOBS=1 HMB_BUILD=$(SOAK_BUILD) $(PYTHON) dv/tests/test_random.py $* 1 \
	  > $(SOAK_LOGS)/seed_$*.log 2>&1; \
	if grep -q '^SOAK seed=' $(SOAK_LOGS)/seed_$*.log; then \
	  sed -n '/^SOAK seed=/,/^SOAK seeds=/p' $(SOAK_LOGS)/seed_$*.log | grep -v '^SOAK seeds='; \
	else \
	  echo "SOAK seed=$* no verdict"; \
	  tail -20 $(SOAK_LOGS)/seed_$*.log; \
	fi
