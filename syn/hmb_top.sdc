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

# -----------------------------------------------------------------------------
# Port-to-port budgets
# -----------------------------------------------------------------------------
# A path from an input to an output of a layout unit is timed with both port
# delays, which would leave the unit 833 ps of the clock. Each such path that
# stays is held to a smaller share here, so that the wires to the neighbours
# keep the rest. The paths were listed by syn/port_paths.tcl on the netlist of
# make synth-pnr. Times in ps
set budget_gate   200
set budget_logic  500
set budget_collar 700

proc hmb_port_budget { wrapper limit from to } {
  if { [current_design] != $wrapper } {
    return
  }
  set from_ports {}
  foreach name $from {
    set from_ports [concat $from_ports [get_ports -quiet -filter "direction == input" $name]]
  }
  set to_ports {}
  foreach name $to {
    set to_ports [concat $to_ports [get_ports -quiet -filter "direction == output" $name]]
  }
  if { [llength $from_ports] == 0 || [llength $to_ports] == 0 } {
    error "hmb: $wrapper has no port of the budget from $from to $to"
  }
  set_max_delay $limit -from $from_ports -to $to_ports
}

if { [lsearch -exact $clocks clk] >= 0 } {
  set gate   [expr { $clk_in_max + $budget_gate + $clk_out_max }]
  set logic  [expr { $clk_in_max + $budget_logic + $clk_out_max }]
  set collar [expr { $clk_in_max + $budget_collar + $clk_out_max }]

  # rst_n gates pready, so that no transfer completes in a reset cycle.
  hmb_port_budget hmb_pnr_access $gate rst_n pready

  # rst_n ends a fuse program pulse at once.
  hmb_port_budget hmb_pnr_fuse $gate rst_n efuse_prog

  # The collar sits beside its SRAM, and the functional access passes it with
  # the test mux and the row and column repair on the way.
  hmb_port_budget hmb_pnr_collar $collar \
    {func_req func_we func_addr func_wdata func_wmask} \
    {mem_req mem_we mem_addr mem_spare_row_en mem_spare_row mem_wdata mem_wmask}
  hmb_port_budget hmb_pnr_collar $collar mem_rdata func_rdata

  # A SELECT on the hop, repair-done and reset block the functional request
  # in the cycle they arrive.
  hmb_port_budget hmb_pnr_collar $logic {hop_cmd repair_done rst_n} {func_busy mem_req mem_we}

  # RA2 releases a slot in the cycle it takes the slice's final fault state.
  hmb_port_budget hmb_pnr_ra2 $logic fault_state slot_released

  # The register file grants a port in the cycle of its request, which the
  # four-cycle bound on the register port wait relies on.
  hmb_port_budget hmb_pnr_rrf $logic {req addr} gnt

  # The scheduler asks for the register file port in the cycle it needs it.
  hmb_port_budget hmb_pnr_sched $logic {load_busy load_rrf_ready run_budget run_rrf_access} rrf_req
}
