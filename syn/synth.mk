# =============================================================================
# synth.mk : OpenROAD flow synthesis and pre-placement timing
# =============================================================================

SYNTH_BUILDS := pnr full
SYNTH_DIR    := $(BUILD_DIR)/synth
SYNTH_CORES  := 2

# Synthesis runs with the option units enabled, whatever the top defaults.
SYNTH_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(abspath $(SYNTH_DIR)) \
	HMB_SYNTH=$* \
	NUM_CORES=$(SYNTH_CORES)

SYNTH_OUT = $(SYNTH_DIR)/hmb_$*

.PHONY: synth $(addprefix synth-,$(SYNTH_BUILDS))

synth: $(addprefix synth-,$(SYNTH_BUILDS))
	@for build in $(SYNTH_BUILDS); do cat $(SYNTH_DIR)/hmb_$$build/summary.txt; done

# A failing step prints the end of its log, and the summary fails on any
# missing section or unparsed line.
$(addprefix synth-,$(SYNTH_BUILDS)): synth-%:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME must name the OpenROAD flow"; exit 1)
	@mkdir -p $(SYNTH_OUT)
	@echo "synth $*: netlist"
	@TMPDIR=/tmp /usr/bin/time -v -o $(SYNTH_OUT)/synth_time.txt \
		$(SYNTH_FLOW) synth > $(SYNTH_OUT)/flow.log 2>&1 \
		|| (tail -n 30 $(SYNTH_OUT)/flow.log; exit 1)
	@echo "synth $*: timing"
	@HMB_TIMING_REPORT=$(abspath $(SYNTH_OUT))/timing.txt \
		/usr/bin/time -v -o $(SYNTH_OUT)/timing_time.txt $(SYNTH_FLOW) run \
		RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=hmb_timing \
		> $(SYNTH_OUT)/timing.log 2>&1 \
		|| (tail -n 30 $(SYNTH_OUT)/timing.log; exit 1)
	@echo "synth $*: units"
	@HMB_UNITS_REPORT=$(abspath $(SYNTH_OUT))/units.json TMPDIR=/tmp \
		/usr/bin/time -v -o $(SYNTH_OUT)/units_time.txt $(SYNTH_FLOW) run-yosys \
		RUN_YOSYS_ARGS="-c $(CURDIR)/syn/units.tcl" > $(SYNTH_OUT)/units.log 2>&1 \
		|| (tail -n 30 $(SYNTH_OUT)/units.log; exit 1)
	@$(HOST_PY) syn/report.py --build $* \
		--time $(SYNTH_OUT)/synth_time.txt \
		--timing $(SYNTH_OUT)/timing.txt \
		--units $(SYNTH_OUT)/units.json \
		--read-log $(SYNTH_DIR)/logs/asap7/hmb_$*/base/1_1_yosys_canonicalize.log \
		--synth-log $(SYNTH_DIR)/logs/asap7/hmb_$*/base/1_2_yosys.log \
		> $(SYNTH_OUT)/summary.txt

# -----------------------------------------------------------------------------
# One layout unit of a chosen build
# -----------------------------------------------------------------------------
# The unit's wrapper and configuration come from syn/pnr/, and HMB_SYNTH on the
# flow's command line replaces the pnr file list that the configuration sets.
SYNTH_UNIT     ?= sched
SYNTH_BUILD    ?= full
SYNTH_UNIT_OUT  = $(SYNTH_DIR)/unit_$(SYNTH_BUILD)/$(SYNTH_UNIT)

SYNTH_UNIT_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	HMB_ROOT=$(CURDIR) \
	HMB_UNIT=$(SYNTH_UNIT) \
	HMB_SYNTH=$(SYNTH_BUILD) \
	WORK_HOME=$(abspath $(SYNTH_DIR)/unit_$(SYNTH_BUILD)) \
	NUM_CORES=$(SYNTH_CORES)

.PHONY: synth-unit

synth-unit:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME must name the OpenROAD flow"; exit 1)
	@mkdir -p $(SYNTH_UNIT_OUT)
	@echo "synth-unit $(SYNTH_UNIT) $(SYNTH_BUILD): netlist"
	@TMPDIR=/tmp /usr/bin/time -v -o $(SYNTH_UNIT_OUT)/synth_time.txt \
		$(SYNTH_UNIT_FLOW) synth > $(SYNTH_UNIT_OUT)/flow.log 2>&1 \
		|| (tail -n 30 $(SYNTH_UNIT_OUT)/flow.log; exit 1)
	@echo "synth-unit $(SYNTH_UNIT) $(SYNTH_BUILD): timing"
	@HMB_TIMING_REPORT=$(abspath $(SYNTH_UNIT_OUT))/timing.txt \
		/usr/bin/time -v -o $(SYNTH_UNIT_OUT)/timing_time.txt $(SYNTH_UNIT_FLOW) run \
		RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=hmb_timing \
		> $(SYNTH_UNIT_OUT)/timing.log 2>&1 \
		|| (tail -n 30 $(SYNTH_UNIT_OUT)/timing.log; exit 1)
	@awk '/^=== design hierarchy ===/ { top = 1 } \
		top && $$3 == "cells" { cells = $$1 } \
		top && $$3 ~ /DFF/ { flops += $$1 } \
		top && $$3 ~ /^fake/ { macros += $$1 } \
		top && /^ *Chip area for top module/ { area = $$NF } \
		END { if (cells == "" || area == "") { print "no design totals" > "/dev/stderr"; exit 1 } \
		      printf "cells %d\nflops %d\nmacros %d\narea %.1f\n", cells, flops, macros, area }' \
		$(SYNTH_DIR)/unit_$(SYNTH_BUILD)/reports/asap7/hmb_pnr_$(SYNTH_UNIT)/base/synth_stat.txt \
		> $(SYNTH_UNIT_OUT)/summary.txt
	@cat $(SYNTH_UNIT_OUT)/timing.txt >> $(SYNTH_UNIT_OUT)/summary.txt
	@cat $(SYNTH_UNIT_OUT)/summary.txt
