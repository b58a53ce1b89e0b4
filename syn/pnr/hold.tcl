# =============================================================================
# hold.tcl : input clock reference, macro hold margin, buffer cap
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
# Macro hold margin
# -----------------------------------------------------------------------------
# Times in ps
set ::hmb_macro_hold_margin 25

# The repair adds hmb_macro_hold_margin of hold uncertainty at the clock pins
# of the RAM macros and removes it afterwards, so the written SDC and the
# signoff never see it. A macro clock pin sits deep in the clock tree, and in
# the routed sequencer unit the write address of a tag history macro behind
# five clock tree buffers lost about 20 ps of hold slack after the last repair.
proc hmb_macro_clock_pins { } {
  set macros [get_cells -quiet -hierarchical * -filter "is_memory"]
  if { [llength $macros] == 0 } {
    return {}
  }
  return [get_pins -quiet -of_objects $macros -filter "direction == input && is_clock"]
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
  set macro_clocks [hmb_macro_clock_pins]
  if { [llength $macro_clocks] > 0 } {
    set_clock_uncertainty -hold $::hmb_macro_hold_margin $macro_clocks
    puts "hmb: $::hmb_macro_hold_margin ps more hold margin at\
          [llength $macro_clocks] macro clock pins"
  }
  hmb_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(HMB_HOLD_BUFFER_PERCENT)
  if { [llength $macro_clocks] > 0 } {
    unset_clock_uncertainty -hold $macro_clocks
  }
}
