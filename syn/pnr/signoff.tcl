# =============================================================================
# signoff.tcl : routed timing per corner and route completeness
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set report $::env(HMB_PNR_REPORT)

# -----------------------------------------------------------------------------
# Parasitics
# -----------------------------------------------------------------------------
# The extracted parasitics of the final step serve both corners. Without them
# the report would fall back to estimates, so a missing file stops here.
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "hmb: no extracted parasitics in $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

# The input reference and the port budgets are taken again on the routed
# clock tree, from the budgets that the repairs saved.
if { ![file exists [file join $::env(OBJECTS_DIR) hmb_port_budgets.sdc]] } {
  error "hmb: no saved port budgets, so the repairs never ran"
}
source [file join [file dirname [info script]] hold.tcl]
hmb_reference_ports

# -----------------------------------------------------------------------------
# Route completeness
# -----------------------------------------------------------------------------
# A net with two or more pins and no wire is unrouted. The power and ground
# nets are left to the grid.
set block [ord::get_db_block]
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  } else {
    incr routed
  }
}

# -----------------------------------------------------------------------------
# Cells
# -----------------------------------------------------------------------------
# Fill and tap cells are left out of the instance count.
set std_cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if { $type == "CORE_SPACER" || $type == "CORE_WELLTAP" || [$master isFiller] } {
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } else {
    incr std_cells
  }
  set area [expr { $area + [ord::dbu_to_microns [$master getWidth]] \
                           * [ord::dbu_to_microns [$master getHeight]] }]
}
set core [$block getCoreArea]
set core_area [expr { [ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]] }]

# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------
# Unconstrained endpoints, ports without a delay, clockless registers,
# combinational loops and the other checks of check_setup
set timing_checks [llength [sta::check_timing_cmd 1 1 1 1 1 1 1]]
check_setup -verbose

set handle [open $report w]
puts $handle "timing_checks $timing_checks"
puts $handle "nets_routed $routed"
puts $handle "nets_unrouted $unrouted"
puts $handle "std_cells $std_cells"
puts $handle "macros $macros"
puts $handle "cell_area [format %.1f $area]"
puts $handle "core_area [format %.1f $core_area]"
foreach corner {WC BC} {
  foreach {check min_max} {setup -max hold -min} {
    set wns [sta::worst_slack $min_max -corner $corner]
    set tns [sta::total_negative_slack $min_max -corner $corner]
    puts $handle "${check}_wns_$corner [format %.3f $wns]"
    puts $handle "${check}_tns_$corner [format %.3f $tns]"
  }
}

# Worst path from an input to an output, or none
foreach corner {WC BC} {
  set worst ""
  set ends [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] \
              -path_delay max -corner $corner -group_path_count 1 -sort_by_slack]
  foreach path_end $ends {
    set slack [get_property $path_end slack]
    if { $worst == "" || $slack < [lindex $worst 0] } {
      set worst [list $slack [get_full_name [get_property $path_end startpoint]] \
                   [get_full_name [get_property $path_end endpoint]]]
    }
  }
  if { $worst == "" } {
    puts $handle "port_setup_$corner none"
  } else {
    lassign $worst slack from to
    puts $handle "port_setup_$corner [format %.3f $slack] $from $to"
  }
}
puts $handle "end"
close $handle

foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -group_path_count 3 \
    -format full_clock_expanded -fields {fanout cap slew}
  report_checks -path_delay min -corner $corner -group_path_count 3 \
    -format full_clock_expanded -fields {fanout cap slew}
}
