# =============================================================================
# units.tcl : cell and flop count per module before flattening
# =============================================================================

# Same front end, mapping and libraries as the flow, without the flatten, so
# the statistics keep one entry per instance.
source $::env(SCRIPTS_DIR)/synth_preamble.tcl
source [file join [file dirname [info script]] slang_fix.tcl]

read_design_sources
hierarchy -check -top $::env(DESIGN_NAME)
hmb_drop_undriven_markers $::env(OBJECTS_DIR)/hmb_unit_markers.il

synth -top $::env(DESIGN_NAME) -run :fine {*}$::env(SYNTH_ARGS)
synth -top $::env(DESIGN_NAME) -run fine: {*}$::env(SYNTH_ARGS)
chformal -remove
delete t:\$print
opt -purge

techmap -map $::env(LATCH_MAP_FILE)
if { [env_var_exists_and_non_empty DFF_LIB_FILE] } {
  dfflibmap -liberty $::env(DFF_LIB_FILE) {*}$lib_dont_use_args
} else {
  dfflibmap {*}$lib_args {*}$lib_dont_use_args
}
opt
setundef -zero
abc {*}$abc_args
opt_clean -purge

tee -q -o $::env(HMB_UNITS_REPORT) stat -json {*}$lib_args -top $::env(DESIGN_NAME)
