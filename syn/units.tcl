# =============================================================================
# units.tcl : cell, flop and area figures per unit
# =============================================================================

# The netlist keeps one module per unit and per collar variant, so the figures
# are read from it without a second synthesis.
yosys -import

foreach lib $::env(LIB_FILES) {
  read_liberty -lib $lib
}
read_verilog -defer $::env(RESULTS_DIR)/1_2_yosys.v
hierarchy -check -top $::env(DESIGN_NAME)

set lib_args {}
foreach lib $::env(LIB_FILES) {
  lappend lib_args -liberty $lib
}
tee -q -o $::env(HMB_UNITS_REPORT) stat -json {*}$lib_args -top $::env(DESIGN_NAME)
