# =============================================================================
# gls.mk : gate-level test of the synthesized pnr netlist
# =============================================================================

GLS_OUT     := $(BUILD_DIR)/synth/results/asap7/hmb_pnr/base/1_2_yosys.v
GLS_NETLIST ?= $(GLS_OUT)
GLS_MODELS  ?=
GLS_GENERIC := $(BUILD_DIR)/gls_generic

.PHONY: gls gls-rtl gls-xcheck gls-generic

# Outside CI. The netlist comes from synth-pnr unless GLS_NETLIST names one.
gls: $(GLS_NETLIST)
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME must name the OpenROAD flow"; exit 1)
	$(PYTHON) dv/gls/run.py --netlist $(GLS_NETLIST) --out $(BUILD_DIR)/gls \
		$(if $(strip $(GLS_MODELS)),--models $(GLS_MODELS))

# A copy of the netlist with the flop behind pready loading x, which the X
# check must catch and trace to that flop.
gls-xcheck: $(GLS_NETLIST)
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME must name the OpenROAD flow"; exit 1)
	$(PYTHON) dv/gls/run.py --netlist $(GLS_NETLIST) --out $(BUILD_DIR)/gls_xcheck \
		--plant-x pready $(if $(strip $(GLS_MODELS)),--models $(GLS_MODELS))

# the same test on the pnr RTL under Verilator, as a check of the test
gls-rtl:
	$(PYTHON) dv/gls/run.py --rtl

$(GLS_OUT):
	$(MAKE) synth-pnr

# The same test on a flat netlist of plain Yosys gates, which takes minutes
# instead of the flow synthesis and spreads X in the same way.
gls-generic:
	@mkdir -p $(GLS_GENERIC)
	@echo "gls-generic: netlist"
	@HMB_BUILD=pnr HMB_GENERIC_OUT=$(abspath $(GLS_GENERIC))/hmb_pnr_generic.v \
		$(YOSYS) -c dv/gls/generic.tcl > $(GLS_GENERIC)/synth.log 2>&1 \
		|| (tail -n 30 $(GLS_GENERIC)/synth.log; exit 1)
	$(PYTHON) dv/gls/run.py --generic --netlist $(GLS_GENERIC)/hmb_pnr_generic.v \
		--out $(GLS_GENERIC)
