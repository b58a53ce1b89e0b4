# =============================================================================
# hold.tcl : hold repair buffer cap for the unit runs
# =============================================================================

# The unit SDC launches inputs at the ideal clock edge while the unit's own
# clock tree delays every capture, so inputs that reach a flop or macro pin
# with little logic need hold buffers. In the small units these outnumber the
# flow's cap of 20% of the instances, so the cap is raised here for the
# repair after clock tree synthesis and after global routing.
if { [info procs hmb_flow_repair_timing_helper] == "" } {
  rename repair_timing_helper hmb_flow_repair_timing_helper
}

proc repair_timing_helper { args } {
  hmb_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(HMB_HOLD_BUFFER_PERCENT)
}
