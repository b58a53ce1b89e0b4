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

# -----------------------------------------------------------------------------
# Netlist and timing steps
# -----------------------------------------------------------------------------
# $(call SYNTH_STEPS,label,output folder,flow command). A failing step prints
# the end of its log.
define SYNTH_STEPS
@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME must name the OpenROAD flow"; exit 1)
@mkdir -p $(2)
@echo "$(1): netlist"
@TMPDIR=/tmp /usr/bin/time -v -o $(2)/synth_time.txt \
	$(3) synth > $(2)/flow.log 2>&1 \
	|| (tail -n 30 $(2)/flow.log; exit 1)
@echo "$(1): timing"
@HMB_TIMING_REPORT=$(abspath $(2))/timing.txt \
	/usr/bin/time -v -o $(2)/timing_time.txt $(3) run \
	RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=hmb_timing \
	> $(2)/timing.log 2>&1 \
	|| (tail -n 30 $(2)/timing.log; exit 1)
endef

# -----------------------------------------------------------------------------
# Whole builds
# -----------------------------------------------------------------------------
.PHONY: synth $(addprefix synth-,$(SYNTH_BUILDS))

synth: $(addprefix synth-,$(SYNTH_BUILDS))
	@for build in $(SYNTH_BUILDS); do cat $(SYNTH_DIR)/hmb_$$build/summary.txt; done

# The summary fails on any missing report, section or unparsed line.
$(addprefix synth-,$(SYNTH_BUILDS)): synth-%:
	$(call SYNTH_STEPS,synth $*,$(SYNTH_OUT),$(SYNTH_FLOW))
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
	$(call SYNTH_STEPS,synth-unit $(SYNTH_UNIT) $(SYNTH_BUILD),$(SYNTH_UNIT_OUT),$(SYNTH_UNIT_FLOW))
	@$(HOST_PY) syn/report.py --build $(SYNTH_BUILD) --unit $(SYNTH_UNIT) \
		--time $(SYNTH_UNIT_OUT)/synth_time.txt \
		--timing-time $(SYNTH_UNIT_OUT)/timing_time.txt \
		--timing $(SYNTH_UNIT_OUT)/timing.txt \
		--stat $(SYNTH_DIR)/unit_$(SYNTH_BUILD)/reports/asap7/hmb_pnr_$(SYNTH_UNIT)/base/synth_stat.txt \
		> $(SYNTH_UNIT_OUT)/summary.txt
	@cat $(SYNTH_UNIT_OUT)/summary.txt
