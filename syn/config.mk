# =============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# =============================================================================

HMB_ROOT  := $(abspath $(dir $(DESIGN_CONFIG))..)
HMB_SYNTH ?= pnr

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
# A configuration that includes this one may set its own design and files.
export PLATFORM        = asap7
export DESIGN_NAME     ?= hmb_top
export DESIGN_NICKNAME ?= hmb_$(HMB_SYNTH)

# The build file lists nest one level deep (-f per unit).
ifndef VERILOG_FILES
export VERILOG_FILES := $(shell cd $(HMB_ROOT) && \
  while read -r first second; do \
    if [ "$$first" = "-f" ]; then cat $$second; else echo $$first; fi; \
  done < rtl/hmb_$(HMB_SYNTH).f | sed 's|^|$(HMB_ROOT)/|')
endif
export VERILOG_FILES

export VERILOG_TOP_PARAMS = FAIL_LOG_EN 1 FUSE_EN 1 TAP_EN 1
export VERILOG_DEFINES    = -D HMB_RAM_MACROS
export SDC_FILE           = $(HMB_ROOT)/syn/hmb_top.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_CANONICALIZE_TCL = $(HMB_ROOT)/syn/canonicalize.tcl

# The canonicalize hook leaves one module per unit and per collar variant,
# each kept through mapping, with constants still propagated across them.
export SYNTH_HIERARCHICAL = 1
export SYNTH_OPT_HIER     = 1
export ADDER_MAP_FILE     :=

# The flow maps constants to one tie cell per module and then buffers every
# port bit that repeats another net, a tie net included. The collar port bits
# above a memory's width are such constants (60,672 buffers in the full
# build), so the whole-design netlists leave them on the tie cell. The layout
# units keep the buffers as port drivers.
ifndef HMB_UNIT
  export SYNTH_INSBUF = 0
endif

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
# Arrays of 2,048 bits or more are mapped by the RAM wrappers to these macros.
HMB_MACROS = fakeram7_256x34 \
             fakeregfile_32x46 \
             fakeregfile_64x64 \
             fakeregfile_128x64

export ADDITIONAL_LEFS  = $(foreach m,$(HMB_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(HMB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55
