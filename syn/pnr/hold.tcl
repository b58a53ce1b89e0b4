# =============================================================================
# hold.tcl : port clock reference, port budgets, macro hold margin
# =============================================================================

# -----------------------------------------------------------------------------
# Port clock reference
# -----------------------------------------------------------------------------
# In the chip every unit port is launched or captured by a register of a
# neighbour on the same clock tree, so once the unit's own tree exists the
# port delays of each clock are taken from the clock arrival at its earliest
# register clock pin. The pin is chosen again before every repair because
# routing changes the clock arrivals.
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

proc hmb_reference_ports { } {
  set references [dict create]
  set arrivals [dict create]
  foreach clock [all_clocks] {
    set name [get_name $clock]
    if { ![get_property $clock is_propagated] } {
      error "hmb: clock $name is still ideal at the port reference"
    }
    lassign [hmb_earliest_sink $clock] pin arrival
    if { $pin == "" } {
      error "hmb: no clock arrival at a register of $name"
    }
    dict set references $name [get_full_name $pin]
    set latest [sta::vertex_worst_arrival_path_rf [lindex [$pin vertices] 0] rise max]
    dict set arrivals $name [sta::time_sta_ui [$latest arrival]]
    puts "hmb: $name ports referenced to [get_full_name $pin]\
          ([sta::format_time $arrival 1] ps earliest register clock arrival)"
  }

  # The delay values are read back from the loaded constraints, because the
  # flow carries them only in its written SDC.
  set sdc [file join $::env(OBJECTS_DIR) hmb_input_delays.sdc]
  write_sdc -no_timestamp $sdc
  set lines [hmb_sdc_lines $sdc]

  set pattern {^set_(input|output)_delay (\S+) -clock \[get_clocks \{(\S+)\}\] (-min|-max) -add_delay(?: -reference_pin \[get_pins \{\S+\}\])? \[get_ports \{(.+)\}\]$}
  set count 0
  foreach line $lines {
    if { ![string match "set_input_delay *" $line]
         && ![string match "set_output_delay *" $line] } {
      continue
    }
    if { ![regexp $pattern $line -> direction delay clock min_max port] } {
      error "hmb: unparsed port delay: $line"
    }
    set_${direction}_delay $delay -clock [get_clocks $clock] $min_max \
      -reference_pin [get_pins [dict get $references $clock]] [get_ports $port]
    incr count
  }
  puts "hmb: $count port delays referenced to the clock tree"

  hmb_reference_port_budgets $lines $arrivals
}

# Written SDC commands, one a line
proc hmb_sdc_lines { sdc } {
  set handle [open $sdc r]
  set text [read $handle]
  close $handle
  regsub -all {\\\n\s*} $text " " text
  return [split $text "\n"]
}

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# A port-to-port path is launched and captured in the chip by registers of the
# neighbouring units on the same clock tree. Its input delay now starts at the
# unit's earliest register clock arrival, while a maximum delay is checked
# against the ideal edge whatever the output reference, so each budget of the
# SDC is widened by the latest arrival at that pin, which is what the setup
# check charges, and the unit's own clock latency is neither charged to the
# path nor credited at the slow corner. The
# budgets are kept as the SDC gave them on the first call, because the written
# SDC holds the widened values afterwards.
proc hmb_reference_port_budgets { lines arrivals } {
  set base [file join $::env(OBJECTS_DIR) hmb_port_budgets.sdc]
  if { ![file exists $base] } {
    set handle [open $base w]
    foreach line $lines {
      if { [regexp {^set_max_delay .*-from \[.*get_ports.* -to \[.*get_ports} $line] } {
        puts $handle $line
      }
    }
    close $handle
  }

  set count 0
  foreach line [hmb_sdc_lines $base] {
    if { $line == "" } {
      continue
    }
    if { ![regexp {^set_max_delay (.*) (-?[0-9.]+)$} $line -> paths limit] } {
      error "hmb: unparsed port budget: $line"
    }
    if { ![dict exists $arrivals clk] } {
      error "hmb: port budget without a clk arrival: $line"
    }
    set widened [expr { $limit + [dict get $arrivals clk] }]
    eval set_max_delay $widened $paths
    incr count
  }
  if { $count > 0 } {
    puts "hmb: $count port budgets widened by\
          [format %.1f [dict get $arrivals clk]] ps of clk arrival"
  }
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
if { [info procs hmb_flow_repair_timing_helper] == ""
     && [info procs repair_timing_helper] != "" } {
  rename repair_timing_helper hmb_flow_repair_timing_helper
}

proc repair_timing_helper { args } {
  hmb_reference_ports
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
