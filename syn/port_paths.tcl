# =============================================================================
# port_paths.tcl : input to output paths of the unit netlists
# =============================================================================

# Run with OpenSTA after make synth-pnr. HMB_NETLIST names the netlist
# (1_2_yosys.v), HMB_LIBS the Liberty files and HMB_PORT_REPORT the report.
# Every unit module of the netlist is linked as the top in turn, and every
# input bit that reaches an output bit through logic alone is listed with the
# delay of its longest path, in ps at the corner of the Liberty files and
# without wires.
foreach name {HMB_NETLIST HMB_LIBS HMB_PORT_REPORT} {
  if { ![info exists ::env($name)] } {
    error "hmb: $name is not set"
  }
}

foreach lib $::env(HMB_LIBS) {
  read_liberty $lib
}

# -----------------------------------------------------------------------------
# Unit modules
# -----------------------------------------------------------------------------
set modules {}
set handle [open $::env(HMB_NETLIST) r]
while { [gets $handle line] >= 0 } {
  if { [regexp {^module (hmb_unit_\S+)\s*\(} $line -> module] } {
    lappend modules $module
  }
}
close $handle
if { [llength $modules] == 0 } {
  error "hmb: no unit module in $::env(HMB_NETLIST)"
}

# -----------------------------------------------------------------------------
# Paths
# -----------------------------------------------------------------------------
set report [open $::env(HMB_PORT_REPORT) w]
set total 0
# Linking consumes the netlist that was read, so it is read once per unit.
foreach module [lsort $modules] {
  read_verilog $::env(HMB_NETLIST)
  link_design $module

  set inputs [dict create]
  foreach port [all_inputs] {
    dict set inputs [get_full_name $port] 1
  }

  set count 0
  foreach output [all_outputs] {
    set to [get_full_name $output]
    foreach start [get_fanin -to $output -startpoints_only -flat] {
      set from [get_full_name $start]
      # an inout port of a cut-out unit reaches itself
      if { ![dict exists $inputs $from] || $from == $to } {
        continue
      }
      set path [lindex [find_timing_paths -from $start -to $output -unconstrained] 0]
      if { $path == "" } {
        error "hmb: $module $from to $to is in the fanin but has no timed path"
      }
      set delay [get_property [lindex [get_property $path points] end] arrival]
      puts $report [format "%s %s %s %.1f" $module $from $to $delay]
      incr count
    }
  }
  puts $report "$module paths $count"
  incr total $count
}
puts $report "units [llength $modules] paths $total"
puts $report "end"
close $report
