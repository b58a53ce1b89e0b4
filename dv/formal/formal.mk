# =============================================================================
# formal.mk : SymbiYosys proofs of the unit harnesses
# =============================================================================

SBY        ?= sby
FORMAL_DIR ?= $(or $(HMB_BUILD),build)/sby

# one run per proof, as file or file:task
FORMAL_RUNS := tbus_leaf rrf tap_cdc:prove tap_cdc:cover flog

FORMAL_TARGETS := $(addprefix formal-,$(subst :,-,$(FORMAL_RUNS)))

.PHONY: formal $(FORMAL_TARGETS)

# Every run must end in PASS. A failed, unknown or timed-out run fails the target.
formal: $(FORMAL_TARGETS)
	@mkdir -p $(FORMAL_DIR)
	@for run in $(subst :,-,$(FORMAL_RUNS)); do \
	  printf '%-16s %s\n' $$run "$$(cat $(FORMAL_DIR)/$$run/status 2>/dev/null || echo MISSING)"; \
	done | tee $(FORMAL_DIR)/summary.txt
	@! grep -qv ' PASS' $(FORMAL_DIR)/summary.txt

define formal_rule
formal-$(subst :,-,$(1)):
	@mkdir -p $(FORMAL_DIR)
	TMPDIR=/tmp $(SBY) -f -d $(FORMAL_DIR)/$(subst :,-,$(1)) dv/formal/$(word 1,$(subst :, ,$(1))).sby $(word 2,$(subst :, ,$(1))) > $(FORMAL_DIR)/$(subst :,-,$(1)).log 2>&1; \
	  grep -o 'DONE ([A-Z]*' $(FORMAL_DIR)/$(subst :,-,$(1)).log | tail -1 | sed 's/DONE (//' > $(FORMAL_DIR)/$(subst :,-,$(1))/status || true; \
	  grep 'summary\|DONE' $(FORMAL_DIR)/$(subst :,-,$(1)).log
endef

$(foreach run,$(FORMAL_RUNS),$(eval $(call formal_rule,$(run))))
