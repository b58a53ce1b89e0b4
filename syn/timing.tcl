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
# meaningless here. Placement buffers and times them.
set_false_path -from [get_ports {rst_n trst_n}]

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
puts $handle "end"
close $handle

report_checks -path_delay max -corner WC -group_path_count 5 -format full_clock_expanded \
  -fields {fanout cap slew}
