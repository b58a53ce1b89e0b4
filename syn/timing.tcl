# =============================================================================
# timing.tcl : pre-placement setup timing at the slow corner
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report $::env(HMB_TIMING_REPORT)
set paths_shown 20

# -----------------------------------------------------------------------------
# Exceptions for this report only
# -----------------------------------------------------------------------------
# The reset nets are not buffered before placement, so their fanout delay is
# meaningless here. Placement buffers them, and the asynchronous reset pins
# are timed from then on.
set_false_path -from [get_ports {rst_n trst_n}]
set ::sta_recovery_removal_checks_enabled 0

# -----------------------------------------------------------------------------
# Worst paths
# -----------------------------------------------------------------------------
proc path_depth { path } {
  set depth 0
  set start_cell [get_full_name [[get_property $path startpoint] instance]]
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    set cell [get_full_name [$pin instance]]
    if { [get_property $pin direction] == "output" && $cell != "" && $cell != $start_cell } {
      incr depth
    }
  }
  return $depth
}

set handle [open $report w]
puts $handle "corner WC"
puts $handle "wns [sta::format_time [sta::worst_slack_cmd max] 1]"
puts $handle "tns [sta::format_time [sta::total_negative_slack_cmd max] 1]"
puts $handle "failing [sta::endpoint_violation_count max]"

foreach path [find_timing_paths -path_delay max -corner WC -group_path_count $paths_shown \
                -endpoint_path_count 1 -sort_by_slack] {
  set slack [format %.1f [get_property $path slack]]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $handle "path $slack [path_depth $path] $start $end"
}

# -----------------------------------------------------------------------------
# Worst register-to-register path per unit
# -----------------------------------------------------------------------------
# Each unit is one instance of the netlist, so a flop belongs to the unit
# named by the first level of its path. The RA1 slices are cut out under
# their module name, and the pattern captures the slice number. Flops of the
# glue and its interface registers fall under the top.
set unit_patterns {
  collars {^g_collar\[\d+\]\.u_collar/}
  tbus    {^u_tbus/}
  sched   {^u_ctrl\.u_sched/}
  seq     {^u_ctrl\.u_seq/}
  ra1     {^hmb_unit_ra1_(\d+)/}
  ra2     {^u_ctrl\.u_ra2/}
  rrf     {^u_ctrl\.u_rrf/}
  rdist   {^u_ctrl\.u_rdist/}
  access  {^u_ctrl\.(?:u_apb|u_csr|g_tap\.u_tap)/}
  fuse    {^u_ctrl\.g_fuse\.u_fuse/}
  flog    {^u_ctrl\.g_flog\.u_flog/}
}
set unit_flops [dict create]
foreach flop [all_registers -cells] {
  set name [string map {\\ ""} [get_full_name $flop]]
  set unit top
  foreach {key pattern} $unit_patterns {
    if { [regexp $pattern $name -> slice] } {
      set unit [expr { $slice == "" ? $key : "${key}_$slice" }]
      break
    }
  }
  dict lappend unit_flops $unit $flop
}

set flop_data_pins [all_registers -data_pins]
foreach unit [lsort [dict keys $unit_flops]] {
  set paths [find_timing_paths -path_delay max -corner WC -group_path_count 1 \
               -from [dict get $unit_flops $unit] -to $flop_data_pins]
  if { [llength $paths] == 0 } {
    puts $handle "unit $unit none"
    continue
  }
  set path [lindex $paths 0]
  set slack [format %.1f [get_property $path slack]]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $handle "unit $unit $slack [path_depth $path] $start $end"
}
puts $handle "end"
close $handle

report_checks -path_delay max -corner WC -group_path_count 5 -format full_clock_expanded \
  -fields {fanout cap slew}
