# =============================================================================
# slang_fix.tcl : removal of false undriven markers from read_slang
# =============================================================================

# With --keep-hierarchy, read_slang drives every bit of an interface array
# that a module does not drive itself with a constant-x buffer. Where sibling
# instances each drive their own element (the RA1 slices into the fault and
# slot interfaces), the marker then conflicts with the real driver after
# flattening, and the conflict is resolved to the constant, which removes the
# slice. The markers are deleted here. A bit left without any driver is tied
# to zero after flattening, which matches the x it had before.
proc hmb_drop_undriven_markers { scratch } {
  yosys select t:\$buf
  yosys write_rtlil -selected $scratch
  yosys select -clear

  set module ""
  set cell ""
  set markers {}
  set handle [open $scratch r]
  while { [gets $handle line] >= 0 } {
    set line [string trim $line]
    if { [regexp {^module \\?(\S+)$} $line -> module] } {
      continue
    }
    if { [regexp {^cell \S+ (\S+)$} $line -> cell] } {
      continue
    }
    if { [regexp {^connect \\A [0-9]+'x+$} $line] } {
      lappend markers [list $module $cell]
    }
  }
  close $handle

  foreach marker $markers {
    yosys cd [lindex $marker 0]
    yosys delete [lindex $marker 1]
    yosys cd
  }
  puts "hmb: [llength $markers] undriven markers removed"
}
