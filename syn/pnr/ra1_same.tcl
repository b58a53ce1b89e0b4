# =============================================================================
# ra1_same.tcl : structure and proof model of one RA1 slice netlist
# =============================================================================

yosys -import

set out     $::env(HMB_SAME_DIR)/$::env(HMB_UNIT)
set top     $::env(DESIGN_NAME)
set netlist $::env(RESULTS_DIR)/1_2_yosys.v

# The macros have no function, so they stay black boxes in the proof model.
# A clock gate's latch output has no function either, so the clock gates are
# left out of it, and hierarchy -check fails on a netlist that holds one.
set macro_libs $::env(ADDITIONAL_LIBS)
set cell_libs  [list]
foreach lib $::env(LIB_FILES) {
  if { [lsearch -exact $macro_libs $lib] < 0 } {
    lappend cell_libs $lib
  }
}

proc hmb_read_netlist { models } {
  design -reset
  foreach lib $::cell_libs {
    if { $models } {
      read_liberty -ignore_miss_func $lib
    } else {
      read_liberty -lib $lib
    }
  }
  foreach lib $::macro_libs {
    read_liberty -lib $lib
  }
  read_verilog -defer $::netlist
  hierarchy -check -top $::top
}

# Cell counts by type
hmb_read_netlist 0
tee -q -o $out.stat stat -top $top

# Netlist with the port names alone. The hidden names are numbered in file
# order, so the two units are compared in processes of their own.
yosys rename -hide $top/w:* $top/c:*
opt_clean -purge
write_verilog -noattr $out.canonical.v

# Ports
blackbox $top
select =$top
write_verilog -noattr -blackboxes -selected $out.ports.v
select -clear

# Flat model for eqy, with the cells' Liberty functions. Every flop is cut
# into an input for its state and an output for its next state, both named
# after its state net (IQ), so the proof compares functions of the ports and
# flop states, from any state. A flop that drives an output port also gets
# a pair named after the port, whose input is left free and whose output is
# unported, as are the clock pins. No flop or latch may be left over.
hmb_read_netlist 1
flatten -noscopeinfo
hierarchy -top $top -purge_lib
yosys rename -hide $top/w:* $top/w:*.IQ %d
opt_clean
expose -evert-dff "$top/t:\$_DFF_P_"
delete -port $top/w:*.c
delete -port $top/w:*.d $top/w:*.IQ.d %d
select -list $top/t:\$_*FF* $top/t:\$_DLATCH* $top/t:\$_SR_*
select -assert-none $top/t:\$_*FF* $top/t:\$_DLATCH* $top/t:\$_SR_*
yosys rename -hide $top/w:*
opt_clean
check -assert
write_rtlil $out.il
