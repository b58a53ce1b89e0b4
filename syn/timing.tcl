# =============================================================================
# timing.tcl : pre-placement setup timing at the slow corner
# =============================================================================

# Each step prints its finishing wall time and memory to the log.
proc hmb_mark { step } {
  set seconds [format %.1f [expr { [sta::elapsed_run_time] }]]
  set megabytes [expr { [sta::memory_usage] / 1000000 }]
  puts "hmb: $step at $seconds s, $megabytes MB"
}

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
hmb_mark "design and SDC read"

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
# Input budgets
# -----------------------------------------------------------------------------
# OpenSTA gives every input port with an input delay tags of its own, and a
# tag lookup slows down as their number grows. The arrival search then takes
# time in the square of the constrained inputs, hours for the full build.
# Before placement the clocks are ideal, and with rising-edge registers only
# an input delay D on a clock of period P gives the same setup check as a
# maximum delay of P - D from the port. The input delays of the SDC are
# therefore replaced by one maximum delay per clock and value, and their
# minimum delays are dropped, which this setup report does not use. A port
# that another constraint names keeps its input delay.
proc hmb_input_budgets { sdc_file } {
  set handle [open $sdc_file r]
  set lines [split [read $handle] "\n"]
  close $handle

  # Delays by port, ports named elsewhere, clocks that qualify
  set delay_pattern {^set_input_delay (\S+) -clock \[get_clocks \{(\S+)\}\] -(max|min)(?: -add_delay)? \[get_ports \{([^ {}]+)\}\]$}
  set clock_pattern {^create_clock -name (\S+) -period (\S+) \[get_ports \{[^ {}]+\}\]$}
  set delays [dict create]
  set named [dict create]
  set periods [dict create]
  foreach line $lines {
    if { [regexp $delay_pattern $line -> value clock bound port] } {
      dict lappend delays $port [list $clock $bound $value]
      continue
    }
    if { [regexp {^set_(clock_latency|clock_uncertainty|propagated_clock)} $line] } {
      puts "hmb: input delays kept, the SDC sets a clock latency, uncertainty or propagation"
      return
    }
    if { [regexp $clock_pattern $line -> clock period] } {
      if { [llength [all_registers -fall_clock [get_clocks $clock]]] == 0 } {
        dict set periods $clock $period
      }
    }
    foreach {match names} [regexp -all -inline {\[get_ports \{([^{}]*)\}\]} $line] {
      foreach name $names {
        dict set named $name 1
      }
    }
  }

  # Ports with one maximum delay, grouped by clock and value
  set groups [dict create]
  set kept 0
  dict for {port entries} $delays {
    set clocks [lsort -unique [lmap entry $entries { lindex $entry 0 }]]
    set maxima [lmap entry $entries {
      if { [lindex $entry 1] ne "max" } { continue }
      lindex $entry 2
    }]
    set clock [lindex $clocks 0]
    if { [dict exists $named $port] || [llength $clocks] != 1 || [llength $maxima] != 1
         || [llength $entries] > 2 || ![dict exists $periods $clock] } {
      incr kept
      continue
    }
    dict lappend groups [list $clock [lindex $maxima 0]] $port
  }

  set port_objects [dict create]
  foreach port [all_inputs] {
    dict set port_objects [get_name $port] $port
  }
  set replaced 0
  dict for {key names} $groups {
    lassign $key clock value
    set ports [lmap name $names { dict get $port_objects $name }]
    # set_max_delay parses its caller's command as a list to find the SDC
    # line, which fails on a braced expression inside brackets.
    set budget [expr { [dict get $periods $clock] - $value }]
    unset_input_delay -clock [get_clocks $clock] $ports
    set_max_delay $budget -from $ports
    incr replaced [llength $ports]
  }
  puts "hmb: input delays of $replaced ports replaced, $kept kept"
}

hmb_input_budgets $::env(RESULTS_DIR)/1_synth.sdc
hmb_mark "exceptions set"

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
hmb_mark "worst slack"
puts $handle "tns [sta::format_time [sta::total_negative_slack_cmd max] 1]"
hmb_mark "total negative slack"
puts $handle "failing [sta::endpoint_violation_count max]"
hmb_mark "failing endpoints"

foreach path [find_timing_paths -path_delay max -corner WC -group_path_count $paths_shown \
                -endpoint_path_count 1 -sort_by_slack] {
  set slack [format %.1f [get_property $path slack]]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $handle "path $slack [path_depth $path] $start $end"
}
hmb_mark "worst paths"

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
hmb_mark "flops sorted by unit"

set flop_data_pins [all_registers -data_pins]
foreach unit [lsort [dict keys $unit_flops]] {
  set paths [find_timing_paths -path_delay max -corner WC -group_path_count 1 \
               -from [dict get $unit_flops $unit] -to $flop_data_pins]
  if { [llength $paths] == 0 } {
    puts $handle "unit $unit none"
    hmb_mark "unit $unit"
    continue
  }
  set path [lindex $paths 0]
  set slack [format %.1f [get_property $path slack]]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $handle "unit $unit $slack [path_depth $path] $start $end"
  hmb_mark "unit $unit"
}
puts $handle "end"
close $handle

report_checks -path_delay max -corner WC -group_path_count 5 -format full_clock_expanded \
  -fields {fanout cap slew}
hmb_mark "report"
