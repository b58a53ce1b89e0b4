# =============================================================================
# hmb_top.sdc : clocks, port delays and clock crossing exceptions
# =============================================================================

# The SDC serves the whole design and every layout unit. A unit without a
# clock or port named here skips it by name.
proc hmb_ports_present { names } {
  set found {}
  foreach name $names {
    set port [get_ports -quiet $name]
    if { [llength $port] > 0 } {
      lappend found $port
    }
  }
  return $found
}

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
# Times in ps
set clk_period  2083
set tck_period 20000

set clocks {}
if { [llength [hmb_ports_present clk]] > 0 } {
  create_clock -name clk -period $clk_period [get_ports clk]
  lappend clocks clk
}
if { [llength [hmb_ports_present tck]] > 0 } {
  create_clock -name tck -period $tck_period [get_ports tck]
  lappend clocks tck
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
set clk_in_max   625
set clk_in_min    50
set clk_out_max  625
set clk_out_min  -30
set tck_in_max  6000
set tck_in_min   500
set tck_out_max 6000
set tck_out_min -500

# Every port but the clocks and the TAP pins belongs to clk.
set tck_names   {trst_n tms tdi tdo tdo_en}
set clk_inputs  {}
set clk_outputs {}
foreach port [all_inputs -no_clocks] {
  if { [lsearch -exact $tck_names [get_name $port]] < 0 } {
    lappend clk_inputs $port
  }
}
foreach port [all_outputs] {
  if { [lsearch -exact $tck_names [get_name $port]] < 0 } {
    lappend clk_outputs $port
  }
}
set tck_inputs  [hmb_ports_present {trst_n tms tdi}]
set tck_outputs [hmb_ports_present {tdo tdo_en}]

# The input delays start at the ideal edge. Once a layout unit has its clock
# tree, syn/pnr/hold.tcl moves their reference to the unit's earliest register
# clock arrival, because the launching register in the chip sits on the same
# tree. Output delays keep the ideal edge, the harder case for setup.
if { [lsearch -exact $clocks clk] >= 0 } {
  if { [llength $clk_inputs] > 0 } {
    set_input_delay -clock clk -max $clk_in_max $clk_inputs
    set_input_delay -clock clk -min $clk_in_min $clk_inputs
  }
  if { [llength $clk_outputs] > 0 } {
    set_output_delay -clock clk -max $clk_out_max $clk_outputs
    set_output_delay -clock clk -min $clk_out_min $clk_outputs
  }
}

if { [lsearch -exact $clocks tck] >= 0 } {
  if { [llength $tck_inputs] > 0 } {
    set_input_delay -clock tck -max $tck_in_max $tck_inputs
    set_input_delay -clock tck -min $tck_in_min $tck_inputs
  }
  if { [llength $tck_outputs] > 0 } {
    set_output_delay -clock tck -max $tck_out_max $tck_outputs
    set_output_delay -clock tck -min $tck_out_min $tck_outputs
  }
}

# -----------------------------------------------------------------------------
# Clock crossing
# -----------------------------------------------------------------------------
# clk and tck have no phase relation. No clock group is declared, so a crossing
# that bypasses the handshake is still timed and shows up as a failing path.

# The first stage of every hmb_sync samples a signal from the other domain.
# The second stage absorbs a metastable value, so the first is not timed.
set sync_first [get_cells -quiet -hierarchical *u_*sync*.meta*]
if {[llength $sync_first] > 0} {
  set_false_path -to $sync_first
}

# The TAP address and write data are held while the request is up, and the
# read data while the acknowledge is up. The far side samples them at least
# two of its own cycles after the synchronized edge, so one clk period bounds
# their skew with margin, and hold across the crossing is not checked.
if { [lsearch -exact $clocks clk] >= 0 && [lsearch -exact $clocks tck] >= 0 } {
  set_max_delay $clk_period -from [get_clocks tck] -to [get_clocks clk]
  set_max_delay $clk_period -from [get_clocks clk] -to [get_clocks tck]
  set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]
}
