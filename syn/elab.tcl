# =============================================================================
# elab.tcl : Yosys elaboration and structural checks of one build
# =============================================================================

set build $::env(HMB_BUILD)
set out build/elab

# -----------------------------------------------------------------------------
# Read and elaborate
# -----------------------------------------------------------------------------
yosys read_slang --top hmb_top -f rtl/hmb_${build}.f
yosys hierarchy -check -top hmb_top
yosys proc
yosys flatten

# -----------------------------------------------------------------------------
# Loops, multiple drivers and latches
# -----------------------------------------------------------------------------
yosys check -assert -nolatches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_DLATCHSR_* t:\$_SR_*

# -----------------------------------------------------------------------------
# Undriven nets
# -----------------------------------------------------------------------------
# read_slang ties every bit without a driver to x through a $buf cell, so
# check never sees it. Those buffers are listed from the RTLIL instead.
yosys select t:\$buf
yosys write_rtlil -selected ${out}/${build}_buf.il
yosys select -clear

set undriven {}
set x_input 0
set handle [open ${out}/${build}_buf.il r]
while {[gets $handle line] >= 0} {
  set line [string trim $line]
  if {[string match "cell *" $line]} {
    set x_input 0
  } elseif {[regexp {^connect \\A .*[0-9]+'[01xz]*x} $line]} {
    set x_input 1
  } elseif {$x_input && [regexp {^connect \\Y (.*)$} $line -> net]} {
    lappend undriven $net
  }
}
close $handle

foreach net $undriven {
  puts "undriven: $net"
}
if {[llength $undriven] > 0} {
  error "[llength $undriven] undriven nets in build ${build}"
}
puts "elab ${build}: no latch, loop, multiple driver or undriven net"
