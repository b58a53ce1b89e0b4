# =============================================================================
# hold.tcl : input clock reference and hold buffer cap
# =============================================================================

# -----------------------------------------------------------------------------
# Input clock reference
# -----------------------------------------------------------------------------
# In the chip every unit input is launched by a register on the same clock
# tree, so once the unit's own tree exists the input delays of each clock are
# taken from the clock arrival at its earliest register clock pin. The pin is
# chosen again before every repair because routing changes the clock arrivals.
proc hmb_earliest_sink { clock } {
  set earliest ""
  set earliest_arrival 0.0
  sta::find_timing
  foreach pin [all_registers -clock $clock -clock_pins] {
    set path [sta::vertex_worst_arrival_path [lindex [$pin vertices] 0] min]
    if { $path == "NULL" } {
      continue
    }
    set arrival [$path arrival]
    if { $earliest == "" || $arrival < $earliest_arrival } {
      set earliest $pin
      set earliest_arrival $arrival
    }
  }
  return [list $earliest $earliest_arrival]
}

proc hmb_reference_inputs { } {
  set references [dict create]
  foreach clock [all_clocks] {
    set name [get_name $clock]
    if { ![get_property $clock is_propagated] } {
      error "hmb: clock $name is still ideal at the input reference"
    }
    lassign [hmb_earliest_sink $clock] pin arrival
    if { $pin == "" } {
      error "hmb: no clock arrival at a register of $name"
    }
    dict set references $name [get_full_name $pin]
    puts "hmb: $name inputs referenced to [get_full_name $pin]\
          ([sta::format_time $arrival 1] ps earliest register clock arrival)"
  }

  # The delay values are read back from the loaded constraints, because the
  # flow carries them only in its written SDC.
  set sdc [file join $::env(OBJECTS_DIR) hmb_input_delays.sdc]
  write_sdc -no_timestamp $sdc
  set handle [open $sdc r]
  set lines [split [read $handle] "\n"]
  close $handle

  set pattern {^set_input_delay (\S+) -clock \[get_clocks \{(\S+)\}\] (-min|-max) -add_delay(?: -reference_pin \[get_pins \{\S+\}\])? \[get_ports \{(.+)\}\]$}
  set count 0
  foreach line $lines {
    if { ![string match "set_input_delay *" $line] } {
      continue
    }
    if { ![regexp $pattern $line -> delay clock min_max port] } {
      error "hmb: unparsed input delay: $line"
    }
    set_input_delay $delay -clock [get_clocks $clock] $min_max \
      -reference_pin [get_pins [dict get $references $clock]] [get_ports $port]
    incr count
  }
  puts "hmb: $count input delays referenced to the clock tree"
}

# -----------------------------------------------------------------------------
# Repair
# -----------------------------------------------------------------------------
# The flow caps hold buffers at 20% of the instances, which the small units
# with macros have exceeded, so the cap is raised to HMB_HOLD_BUFFER_PERCENT.
if { [info procs hmb_flow_repair_timing_helper] == "" } {
  rename repair_timing_helper hmb_flow_repair_timing_helper
}

proc repair_timing_helper { args } {
  hmb_reference_inputs
  hmb_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(HMB_HOLD_BUFFER_PERCENT)
}
