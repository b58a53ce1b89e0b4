# =============================================================================
# config.mk : OpenROAD flow configuration of one layout unit
# =============================================================================

# The platform, file list, macros and corners come from the synthesis
# configuration. HMB_ROOT and HMB_UNIT are given on the command line, because
# syn/config.mk derives its root from DESIGN_CONFIG.
HMB_SYNTH := pnr
include $(HMB_ROOT)/syn/config.mk

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------
# unit   wrapper            parameters
HMB_UNIT_ra1_0  = hmb_pnr_ra1      SLOT 0
HMB_UNIT_ra1_1  = hmb_pnr_ra1      SLOT 1
HMB_UNIT_ra2    = hmb_pnr_ra2
HMB_UNIT_tbus   = hmb_pnr_tbus
HMB_UNIT_sched  = hmb_pnr_sched
HMB_UNIT_flog   = hmb_pnr_flog
HMB_UNIT_seq    = hmb_pnr_seq
HMB_UNIT_rrf    = hmb_pnr_rrf
HMB_UNIT_rdist  = hmb_pnr_rdist
HMB_UNIT_fuse   = hmb_pnr_fuse
HMB_UNIT_access = hmb_pnr_access

# One unit a collar, each with its collar ID tied as in hmb_top
$(foreach c,$(shell seq 0 15),$(eval HMB_UNIT_collar_$(c) = hmb_pnr_collar INDEX $(c)))

HMB_UNIT_SPEC = $(HMB_UNIT_$(HMB_UNIT))
ifeq ($(strip $(HMB_UNIT_SPEC)),)
  $(error HMB_UNIT must name a layout unit, not "$(HMB_UNIT)")
endif

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export DESIGN_NAME        = $(firstword $(HMB_UNIT_SPEC))
export DESIGN_NICKNAME    = hmb_pnr_$(HMB_UNIT)
export VERILOG_FILES     += $(HMB_ROOT)/syn/pnr/$(DESIGN_NAME).sv
export VERILOG_TOP_PARAMS = $(wordlist 2,$(words $(HMB_UNIT_SPEC)),$(HMB_UNIT_SPEC))

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# The die of a unit is sized from its cell area, but a unit whose ports
# outnumber the pin positions on that perimeter needs a lower utilization.
# The access unit has 2,113 ports, and 40% gives it room for 1,608. The test
# bus has 3,386 ports, and 40% gives it room for 2,468.
HMB_UTILIZATION_access = 20
HMB_UTILIZATION_tbus   = 20

# RA2 at the default utilization ended global routing with congestion.
HMB_UTILIZATION_ra2    = 30

ifneq ($(HMB_UTILIZATION_$(HMB_UNIT)),)
  export CORE_UTILIZATION = $(HMB_UTILIZATION_$(HMB_UNIT))
endif

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
# The flow's metric reports after resizing, detailed placement, clock tree
# synthesis, global routing and the final step each search the worst input to
# register path at both checks, which takes minutes on a unit with thousands
# of ports. They are skipped, because the unit figures come from
# signoff.tcl and the router's own metrics.
export SKIP_REPORT_METRICS = 1

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
export HOLD_SLACK_MARGIN ?= 10

# The test bus and RA2 outputs are mostly flop outputs with a hold buffer
# each. In both units the routed clock tree gave a later reference pin than
# the last repair saw, which left one output 0.1 ps (test bus) and 0.6 ps
# (RA2, rrf_we) short of hold with the 10 ps margin.
HMB_HOLD_MARGIN_tbus = 20
HMB_HOLD_MARGIN_ra2  = 20

ifneq ($(HMB_HOLD_MARGIN_$(HMB_UNIT)),)
  export HOLD_SLACK_MARGIN = $(HMB_HOLD_MARGIN_$(HMB_UNIT))
endif

# Before each repair after the clock tree, hold.tcl takes the input delays
# from the clock tree and lets hold buffers reach this percentage of the
# instances.
export HMB_HOLD_BUFFER_PERCENT ?= 100
export PRE_CTS_TCL             = $(HMB_ROOT)/syn/pnr/hold.tcl
export PRE_GLOBAL_ROUTE_TCL    = $(HMB_ROOT)/syn/pnr/hold.tcl
