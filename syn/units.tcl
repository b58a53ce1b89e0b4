# =============================================================================
# units.tcl : cell and flop count per unit
# =============================================================================

# The design is read as in the flow, flattened while the cell names still
# carry their instance paths, and cut into one submodule per unit. Each unit
# is then mapped with the flow's libraries and ABC script, and constants and
# unused outputs are still propagated across units (-hieropt).
source $::env(SCRIPTS_DIR)/synth_preamble.tcl
source [file join [file dirname [info script]] slang_fix.tcl]

read_design_sources
hierarchy -check -top $::env(DESIGN_NAME)
hmb_drop_undriven_markers $::env(OBJECTS_DIR)/hmb_unit_markers.il
flatten
setundef -undriven -zero

# submod does not move memories that are not yet cells
memory_collect

# -----------------------------------------------------------------------------
# Units by instance path
# -----------------------------------------------------------------------------
# Brackets are matched with ? because they are pattern characters.
set top $::env(DESIGN_NAME)
set units {
  hmb_unit_collars {*g_collar?*?.u_collar.*}
  hmb_unit_tbus    {*u_tbus.*}
  hmb_unit_sched   {*u_ctrl.*u_sched.*}
  hmb_unit_seq     {*u_ctrl.*u_seq.*}
  hmb_unit_ra2     {*u_ctrl.*u_ra2.*}
  hmb_unit_rrf     {*u_ctrl.*u_rrf.*}
  hmb_unit_rdist   {*u_ctrl.*u_rdist.*}
  hmb_unit_access  {*u_ctrl.*u_apb.* *u_ctrl.*u_csr.* *u_ctrl.*g_tap.u_tap.*}
  hmb_unit_fuse    {*u_ctrl.*g_fuse.u_fuse.*}
  hmb_unit_flog    {*u_ctrl.*g_flog.u_flog.*}
}
for {set slot 0} {$slot < 8} {incr slot} {
  lappend units hmb_unit_ra1_$slot "*u_ctrl.*g_ra1?${slot}?.u_ra1.*"
}

foreach {name patterns} $units {
  set objects {}
  foreach pattern $patterns {
    lappend objects $top/c:$pattern
  }
  select -set unit {*}$objects
  if { [llength [tee -q -s result.string select -list @unit]] > 0 } {
    submod -name $name @unit
  }
  select -clear
}

# -----------------------------------------------------------------------------
# Mapping
# -----------------------------------------------------------------------------
synth -top $top -hieropt -run :fine {*}$::env(SYNTH_ARGS)
synth -top $top -hieropt -run fine: {*}$::env(SYNTH_ARGS)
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

tee -q -o $::env(HMB_UNITS_REPORT) stat -json {*}$lib_args -top $top
