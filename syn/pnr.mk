# =============================================================================
# pnr.mk : OpenROAD flow layout, unit by unit
# =============================================================================

PNR_COLLARS := $(addprefix collar_,$(shell seq 0 15))
PNR_UNITS   := ra1_0 ra2 tbus sched $(PNR_COLLARS) flog ra1_1 seq rrf rdist fuse access
PNR_UNIT  ?= $(PNR_UNITS)
PNR_DIR   := $(BUILD_DIR)/pnr
PNR_CORES ?= 3

PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	HMB_ROOT=$(CURDIR) \
	HMB_UNIT=$* \
	WORK_HOME=$(CURDIR)/$(PNR_DIR) \
	NUM_CORES=$(PNR_CORES)

PNR_OUT      = $(PNR_DIR)/hmb_pnr_$*
PNR_WRAPPERS = $(sort $(basename $(notdir $(wildcard syn/pnr/hmb_pnr_*.sv))))

.PHONY: pnr pnr-report pnr-lint $(addprefix pnr-,$(PNR_UNITS))

# Units run one after another, and the table covers every unit asked for.
pnr:
	@status=0; \
	for unit in $(PNR_UNIT); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

pnr-report:
	@$(HOST_PY) syn/pnr_report.py --work $(PNR_DIR) $(PNR_UNIT)

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME must name the OpenROAD flow"; exit 1)
	@mkdir -p $(PNR_OUT)
	@echo "pnr $*: layout"
	@TMPDIR=/tmp $(PNR_FLOW) finish > $(PNR_OUT)/flow.log 2>&1 \
		|| (tail -n 30 $(PNR_OUT)/flow.log; exit 1)
	@echo "pnr $*: signoff"
	@HMB_PNR_REPORT=$(CURDIR)/$(PNR_OUT)/signoff.txt $(PNR_FLOW) run \
		RUN_SCRIPT=$(CURDIR)/syn/pnr/signoff.tcl RUN_LOG_NAME_STEM=hmb_signoff \
		> $(PNR_OUT)/signoff.log 2>&1 \
		|| (tail -n 30 $(PNR_OUT)/signoff.log; exit 1)

# Verilator -Wall and slang on every wrapper with the pnr build
pnr-lint:
	@for wrapper in $(PNR_WRAPPERS); do \
	  echo "pnr-lint $$wrapper"; \
	  $(VERILATOR) --lint-only -Wall --top-module $$wrapper rtl/lint/hmb.vlt syn/pnr/pnr.vlt \
	    -f rtl/hmb_pnr.f syn/pnr/$$wrapper.sv || exit 1; \
	  $(SLANG) -q -f rtl/lint/slang.f --top $$wrapper -f rtl/hmb_pnr.f syn/pnr/$$wrapper.sv \
	    || exit 1; \
	done
