# =============================================================================
# pnr.mk : OpenROAD flow layout, unit by unit
# =============================================================================

PNR_COLLARS := $(addprefix collar_,$(shell seq 0 15))
PNR_UNITS   := ra1_0 ra2 tbus sched $(PNR_COLLARS) flog ra1_1 seq rrf rdist fuse access
PNR_UNIT  ?= $(PNR_UNITS)
PNR_DIR   := $(BUILD_DIR)/pnr
# Eight threads bring the RA1 slices to about an hour each, with a peak of
# about 12 GB in detailed routing, since the units run one after another.
PNR_CORES ?= 8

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
# Each unit starts from an empty folder, so that no result, saved budget or
# signoff of an earlier run is taken up again.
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
	@rm -rf $(PNR_OUT) $(foreach kind,results logs objects reports,$(PNR_DIR)/$(kind)/asap7/hmb_pnr_$*)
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

# -----------------------------------------------------------------------------
# RA1 slice equivalence
# -----------------------------------------------------------------------------
# Both slices are synthesized as make pnr does it. Their cell counts, ports
# and netlists with the port names alone must be identical, and eqy must
# prove slice 1 equivalent to slice 0.
PNR_SAME_UNITS := ra1_0 ra1_1
PNR_SAME_DIR   := $(PNR_DIR)/ra1_same

.PHONY: pnr-ra1-same pnr-netlists $(addprefix pnr-synth-,$(PNR_UNITS))

$(addprefix pnr-synth-,$(PNR_UNITS)): pnr-synth-%:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME must name the OpenROAD flow"; exit 1)
	@mkdir -p $(PNR_OUT)
	@echo "pnr $*: synthesis"
	@TMPDIR=/tmp $(PNR_FLOW) synth > $(PNR_OUT)/synth.log 2>&1 \
		|| (tail -n 30 $(PNR_OUT)/synth.log; exit 1)

pnr-ra1-same: PNR_CORES = 2
pnr-ra1-same:
	@for unit in $(PNR_SAME_UNITS); do \
	  $(MAKE) --no-print-directory pnr-synth-$$unit PNR_CORES=$(PNR_CORES) || exit 1; \
	done
	@rm -rf $(PNR_SAME_DIR)
	@mkdir -p $(PNR_SAME_DIR)
	@echo "pnr-ra1-same: structure"
	@for unit in $(PNR_SAME_UNITS); do \
	  HMB_SAME_DIR=$(CURDIR)/$(PNR_SAME_DIR) $(PNR_FLOW) HMB_UNIT=$$unit run-yosys \
	    RUN_YOSYS_ARGS="-c $(CURDIR)/syn/pnr/ra1_same.tcl" > $(PNR_SAME_DIR)/$$unit.log 2>&1 \
	    || { tail -n 30 $(PNR_SAME_DIR)/$$unit.log; exit 1; }; \
	done
	@echo "pnr-ra1-same: proof"
	@cd $(PNR_SAME_DIR) && eqy -d eqy -j $(PNR_CORES) $(CURDIR)/syn/pnr/ra1_same.eqy \
		> eqy.log 2>&1 || tail -n 20 eqy.log
	@cd $(PNR_SAME_DIR); status=0; proof=ERROR; \
	for word in PASS FAIL UNKNOWN TIMEOUT ERROR; do test -e eqy/$$word && proof=$$word; done; \
	test $$proof = PASS || status=1; \
	for unit in $(PNR_SAME_UNITS); do \
	  cells=$$(awk '$$2 == "cells" { print $$1 }' $$unit.stat); \
	  flops=$$(awk '$$2 ~ /^DFF/ { sum += $$1 } END { print sum + 0 }' $$unit.stat); \
	  test -n "$$cells" || { echo "pnr-ra1-same: no cell count in $$unit.stat"; status=1; }; \
	  counts="$$counts, $$unit $$cells cells ($$flops flops)"; \
	done; \
	for part in stat ports.v canonical.v; do \
	  case $$part in stat) label="cell counts";; ports.v) label=ports;; *) label="unnamed netlist";; esac; \
	  if cmp -s ra1_0.$$part ra1_1.$$part; then same="$$same, $$label"; \
	  else differ="$$differ, $$label"; status=1; fi; \
	done; \
	test -n "$$same" || same=", none"; \
	test -n "$$differ" || differ=", none"; \
	if ! cmp -s ra1_0.stat ra1_1.stat; then \
	  echo "pnr-ra1-same: stat figures that differ (ra1_0, ra1_1, change)"; \
	  awk 'NF == 2 && $$1 ~ /^[0-9]+$$/ { count[FILENAME == "ra1_1.stat", $$2] = $$1; seen[$$2] = 1 } \
	    END { for (name in seen) if (count[0, name] != count[1, name]) \
	      printf "  %-24s %8d %8d %+8d\n", name, count[0, name], count[1, name], \
	        count[1, name] - count[0, name] }' ra1_0.stat ra1_1.stat; \
	fi; \
	verdict=$$(test $$status = 0 && echo SAME || echo DIFFERENT); \
	echo "pnr-ra1-same: $$verdict, eqy $$proof$$counts," \
	  "identical: $${same#, }, different: $${differ#, }"; \
	exit $$status

# -----------------------------------------------------------------------------
# Unit netlist checksums
# -----------------------------------------------------------------------------
# Each unit asked for is synthesized as make pnr does it, and the checksum of
# its netlist is taken without the attribute lines, which carry source line
# numbers. Equal checksums from two trees show that a layout of one stands for
# the other.
PNR_NETLISTS := $(PNR_DIR)/netlists.txt

pnr-netlists: PNR_CORES = 2
pnr-netlists:
	@rm -f $(PNR_NETLISTS)
	@for unit in $(PNR_UNIT); do \
	  $(MAKE) --no-print-directory pnr-synth-$$unit PNR_CORES=$(PNR_CORES) || exit 1; \
	  netlist=$(PNR_DIR)/results/asap7/hmb_pnr_$$unit/base/1_2_yosys.v; \
	  test -s $$netlist || { echo "pnr-netlists: no netlist $$netlist"; exit 1; }; \
	  sum=$$(grep -v '^ *(\*.*\*) *$$' $$netlist | sha256sum | cut -c1-16); \
	  cells=$$(grep -c '_ASAP7_75t_[RLS]\|fakeram\|fakeregfile' $$netlist); \
	  echo "$$unit $$sum $$cells" >> $(PNR_NETLISTS); \
	done
	@cat $(PNR_NETLISTS)
