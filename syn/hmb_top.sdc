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
# Times in ps
set ext_in_max   625
set ext_in_min    50
set ext_out_max  625
set ext_out_min  -30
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

# The delays start at the ideal edge. Once a layout unit has its clock tree,
# syn/pnr/hold.tcl moves their reference to the unit's earliest register clock
# arrival, because the neighbour's registers sit on the same tree.
if { [lsearch -exact $clocks clk] >= 0 } {
  if { [llength $clk_inputs] > 0 } {
    set_input_delay -clock clk -max $ext_in_max $clk_inputs
    set_input_delay -clock clk -min $ext_in_min $clk_inputs
  }
  if { [llength $clk_outputs] > 0 } {
    set_output_delay -clock clk -max $ext_out_max $clk_outputs
    set_output_delay -clock clk -min $ext_out_min $clk_outputs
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
# Connections between layout units
# -----------------------------------------------------------------------------
# The delays above hold for the ports that leave hmb_top. A connection between
# two layout units is split instead. The sender must deliver by its arrival
# after its earliest register clock, and the receiver allows the arrival plus
# a margin, so the two shares of every connection add up to the period less
# the margin. The margin covers the wire between the units and a skew of up
# to unit_skew between the earliest register clocks of any two units, which
# the top-level clock tree must keep. For hold, every unit output changes no
# earlier than the receiver's minimum input delay plus that skew.
set unit_skew       40
set unit_margin     60
set unit_arrival  1010
set unit_out_min  [expr { -($ext_in_min + $unit_skew) }]

# Arrivals of the connections that pass a unit from port to port on their way
# (see the budgets below), so that each chain fits one period.
#   run_budget, CSR register request, load busy, register file ready
#     -> scheduler 500 -> register file request -> register file 450 -> grant
#   RA1 fault state -> RA2 500 -> slot release -> scheduler
#   test bus hop, repair-done -> collar 500 -> SRAM port (external)
set early_arrival    250
set request_arrival  [expr { $early_arrival + $unit_margin + 500 }]
set grant_arrival    [expr { $request_arrival + $unit_margin + 450 }]
set fault_arrival    700
set release_arrival  [expr { $fault_arrival + $unit_margin + 500 }]
set hop_arrival      [expr { $clk_period - $ext_out_max - 500 - $unit_margin }]

# Ports of each wrapper that connect to another unit, with the arrival of the
# connection. An entry without a figure takes unit_arrival. A wrapper port not
# listed leaves hmb_top and keeps the delays above.
set unit_ports [dict create]
dict set unit_ports hmb_pnr_access {
  run_cmd_valid {} run_cmd_open {} run_cmd {} run_enable {} run_abort_stop_en {}
  run_budget early run_busy {} run_stopped {} run_done {} run_cmd_err {}
  run_weight_skip {} run_mem_status {} run_cnt_pass {} run_cnt_fail {}
  run_cnt_repaired {} run_cnt_irreparable {} run_run_cycles {}
  uc_we {} uc_elem {} uc_word {} uc_wdata {} uc_strb {} uc_rdata {} uc_ready {}
  uc_ready_next {} uc_program_ok {}
  rrf_req early rrf_we {} rrf_addr request rrf_wdata {} rrf_gnt grant
  rrf_rvalid {} rrf_rdata {}
  load_busy early load_error {} load_repair_done {} load_rrf_ready early
  tag_err {} fuse_err {} fuse_next_rec {} fuse_bad_recs {}
  diag_stop_n {} diag_rd_req {} diag_rd_entry {} diag_rd_valid {} diag_rd_data {}
  diag_count {} diag_dropped {}
}
dict set unit_ports hmb_pnr_collar {
  hop_cmd hop hop_fail {} chain_shift {} chain_si {} chain_so {} repair_done hop
}
dict set unit_ports hmb_pnr_flog {
  slot_start {} slot_mem {} slot_mode {} afail {} diag_arm {} diag_resume {}
  diag_stop_n {} diag_stop {} diag_rd_req {} diag_rd_entry {} diag_rd_valid {}
  diag_rd_data {} diag_count {} diag_dropped {}
}
dict set unit_ports hmb_pnr_fuse {
  fuse_sense_start {} fuse_prog_start {} fuse_abort {} fuse_busy {} fuse_done {}
  fuse_sensed {} fuse_err {} fuse_next_rec {} fuse_bad_recs {}
  rrf_req request rrf_we {} rrf_addr request rrf_wdata {} rrf_gnt grant
  rrf_rvalid {} rrf_rdata {}
  load_busy early load_error {} load_repair_done {} load_rrf_ready early
}
dict set unit_ports hmb_pnr_ra1 {
  start {} mem {} desc {} mode {} rows_avail {} cols_avail {} abort_stop_en {}
  halt {} fail {} state fault take {}
}
dict set unit_ports hmb_pnr_ra2 {
  slot_start {} slot_mem {} slot_mode {} slot_released release fault_state fault
  fault_take {} report_valid {} report_mem {} report_status {} report_abort {}
  rrf_req request rrf_we {} rrf_addr request rrf_wdata {} rrf_gnt grant
  rrf_rvalid {} rrf_rdata {}
}
dict set unit_ports hmb_pnr_rdist {
  load_req {} load_busy early load_done {} load_error {} load_repair_done {}
  load_rrf_ready early fuse_sensed {}
  rrf_req request rrf_we {} rrf_addr request rrf_wdata {} rrf_gnt grant
  rrf_rvalid {} rrf_rdata {}
  chain_shift {} chain_head {} chain_tail {} repair_done hop
}
dict set unit_ports hmb_pnr_rrf {
  req request we {} addr request wdata {} gnt grant rvalid {} rdata {}
  rrf_ready early spare_use {}
}
dict set unit_ports hmb_pnr_sched {
  run_cmd_valid {} run_cmd {} run_enable {} run_budget early run_abort_stop_en {}
  run_rrf_access early run_busy {} run_stopped {} run_done {} run_cmd_err {}
  run_weight_skip {} run_mem_status {} run_cnt_pass {} run_cnt_fail {}
  run_cnt_repaired {} run_cnt_irreparable {} run_run_cycles {}
  slot_start {} slot_mem {} slot_desc {} slot_mode {} slot_rows_avail {}
  slot_cols_avail {} slot_abort {} slot_abort_stop_en {} slot_busy {}
  slot_end_sent {} slot_halt {} slot_released release
  report_valid {} report_mem {} report_status {} report_abort {}
  rrf_req request rrf_we {} rrf_addr request rrf_wdata {} rrf_gnt grant
  rrf_rvalid {} rrf_rdata {} spare_use {}
  load_req {} load_busy early load_done {} load_error {} load_repair_done {}
  load_rrf_ready early fuse_sense_start {} fuse_prog_start {} fuse_abort {}
  fuse_busy {} fuse_done {} diag_arm {} diag_resume {} diag_stopped {}
}
dict set unit_ports hmb_pnr_seq {
  uc_we {} uc_elem {} uc_word {} uc_wdata {} uc_strb {} uc_rdata {} uc_ready {}
  uc_ready_next {} uc_program_ok {}
  slot_start {} slot_mem {} slot_desc {} slot_mode {} slot_abort {} slot_busy {}
  slot_end_sent {} slot_halt {} lane_cmd {} lane_fail {} afail {} tag_err {}
  diag_arm {} diag_resume {} diag_stop {} diag_stopped {}
}
dict set unit_ports hmb_pnr_tbus {
  lane_cmd {} lane_fail {} hop_cmd hop hop_fail {}
}

set arrival_of [dict create \
  {}      $unit_arrival \
  early   $early_arrival \
  request $request_arrival \
  grant   $grant_arrival \
  fault   $fault_arrival \
  release $release_arrival \
  hop     $hop_arrival]

# Input and output delays of a unit port, by name
set unit_in_max  [dict create]
set unit_out_max [dict create]

# A layout wrapper is timed against its neighbours, so it must be listed and
# must have the clock.
set design [current_design]
if { [string match hmb_pnr_* $design] } {
  if { ![dict exists $unit_ports $design] } {
    error "hmb: layout wrapper $design has no entry in unit_ports"
  }
  if { [lsearch -exact $clocks clk] < 0 } {
    error "hmb: layout wrapper $design has no clk port"
  }
}
if { [lsearch -exact $clocks clk] >= 0 && [dict exists $unit_ports $design] } {
  dict for {name kind} [dict get $unit_ports $design] {
    set arrival [dict get $arrival_of $kind]
    set inputs  [get_ports -quiet -filter "direction == input" $name]
    set outputs [get_ports -quiet -filter "direction == output" $name]
    if { [llength $inputs] + [llength $outputs] == 0 } {
      error "hmb: $design has no port $name"
    }
    if { [llength $inputs] > 0 } {
      set in_max [expr { $arrival + $unit_margin }]
      set_input_delay -clock clk -max $in_max $inputs
      set_input_delay -clock clk -min $ext_in_min $inputs
      dict set unit_in_max $name $in_max
    }
    if { [llength $outputs] > 0 } {
      set out_max [expr { $clk_period - $arrival }]
      set_output_delay -clock clk -max $out_max $outputs
      set_output_delay -clock clk -min $unit_out_min $outputs
      dict set unit_out_max $name $out_max
    }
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
# A path from an input to an output of a layout unit is held to a share of the
# period, so that the units before and after it keep theirs. The limit adds
# the two port delays, which the check charges. The paths were listed by
# syn/port_paths.tcl on the netlist of make synth-pnr. Times in ps
set budget_gate    200
set budget_logic   500
set budget_grant   450
set budget_collar  700

# The largest delay of the named ports, each taken from the unit table or
# else from the delay of a port that leaves hmb_top
proc hmb_port_delay { table default names } {
  set delay {}
  foreach name $names {
    set port_delay $default
    if { [dict exists $table $name] } {
      set port_delay [dict get $table $name]
    }
    if { $delay eq {} || $port_delay > $delay } {
      set delay $port_delay
    }
  }
  return $delay
}

proc hmb_port_budget { wrapper budget from to } {
  global ext_in_max ext_out_max unit_in_max unit_out_max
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
  set limit [expr { [hmb_port_delay $unit_in_max $ext_in_max $from] + $budget \
                    + [hmb_port_delay $unit_out_max $ext_out_max $to] }]
  set_max_delay $limit -from $from_ports -to $to_ports
}

if { [lsearch -exact $clocks clk] >= 0 } {
  # rst_n gates pready, so that no transfer completes in a reset cycle.
  hmb_port_budget hmb_pnr_access $budget_gate rst_n pready

  # rst_n ends a fuse program pulse at once.
  hmb_port_budget hmb_pnr_fuse $budget_gate rst_n efuse_prog

  # The collar sits beside its SRAM, and the functional access passes it with
  # the test mux and the row and column repair on the way.
  hmb_port_budget hmb_pnr_collar $budget_collar \
    {func_req func_we func_addr func_wdata func_wmask} \
    {mem_req mem_we mem_addr mem_spare_row_en mem_spare_row mem_wdata mem_wmask}
  hmb_port_budget hmb_pnr_collar $budget_collar mem_rdata func_rdata

  # A SELECT on the hop, repair-done and reset block the functional request
  # in the cycle they arrive.
  hmb_port_budget hmb_pnr_collar $budget_logic hop_cmd {func_busy mem_req mem_we}
  hmb_port_budget hmb_pnr_collar $budget_logic repair_done {func_busy mem_req mem_we}
  hmb_port_budget hmb_pnr_collar $budget_logic rst_n {func_busy mem_req mem_we}

  # RA2 releases a slot in the cycle it takes the slice's final fault state.
  hmb_port_budget hmb_pnr_ra2 $budget_logic fault_state slot_released

  # The register file grants a port in the cycle of its request, which the
  # four-cycle bound on the register port wait relies on.
  hmb_port_budget hmb_pnr_rrf $budget_grant {req addr} gnt

  # The scheduler asks for the register file port in the cycle it needs it.
  hmb_port_budget hmb_pnr_sched $budget_logic {load_busy load_rrf_ready run_budget run_rrf_access} rrf_req
}
