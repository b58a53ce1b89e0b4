# =============================================================================
# generic.tcl : flat Yosys gate netlist of one build for the X check
# =============================================================================

set build $::env(HMB_BUILD)
set out $::env(HMB_GENERIC_OUT)

# -----------------------------------------------------------------------------
# Reading
# -----------------------------------------------------------------------------
# The sources are read as the flow reads them, with the RAM macros as black
# boxes and the option units enabled.
set args {}
foreach model [lsort [glob rtl/common/macros/*.sv]] {
  lappend args $model --blackboxed-module [file rootname [file tail $model]]
}
yosys read_slang -D SYNTHESIS -D HMB_RAM_MACROS --compat=vcs --ignore-assertions \
  --top hmb_top -G FAIL_LOG_EN=1 -G FUSE_EN=1 -G TAP_EN=1 {*}$args -f rtl/hmb_${build}.f
yosys setattr -unset init
yosys hierarchy -check -top hmb_top

# -----------------------------------------------------------------------------
# Mapping
# -----------------------------------------------------------------------------
# The ASAP7 library has no enable or synchronous reset flop, and its cell
# models are built from and/or primitives, which pass an unknown select on
# even where both data inputs agree. Enables and synchronous resets are
# therefore moved into logic, and every mux is mapped to simple gates, so
# that this netlist spreads X as the flow netlist does.
#
# ABC maps the logic before the enables and resets are moved, and their
# muxes are then built from AND and OR gates. Given a flop's own output
# beside the data, ABC may rebuild the load of a known value as q & ~q, which
# stays X in simulation when the flop has never been loaded.
yosys synth -flatten -top hmb_top -noabc
yosys abc -g AND,NAND,OR,NOR,XOR,XNOR,ANDNOT,ORNOT
yosys dfflegalize -cell {$_DFF_?_} x -cell {$_DFF_???_} x
yosys techmap -map dv/gls/generic_mux.v
yosys techmap
yosys opt_clean -purge
yosys stat
yosys write_verilog -noexpr -noattr $out
