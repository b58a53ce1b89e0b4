# =============================================================================
# canonicalize.tcl : unit hierarchy for the flow after reading
# =============================================================================

source [file join [file dirname [info script]] slang_fix.tcl]

hmb_drop_undriven_markers $::env(OBJECTS_DIR)/hmb_markers.il

# -----------------------------------------------------------------------------
# Module lists
# -----------------------------------------------------------------------------
# The log that tee captures also holds the warning that a pattern matched no
# module, as it does in a layout unit without collars, so that line is dropped.
proc hmb_list_modules { pattern } {
  set modules [list]
  foreach line [split [tee -q -s result.string select -list-mod $pattern] "\n"] {
    set line [string trim $line]
    if { $line ne "" && ![string match "Warning:*" $line] } {
      lappend modules $line
    }
  }
  return $modules
}

# -----------------------------------------------------------------------------
# Collars
# -----------------------------------------------------------------------------
# read_slang makes one module per instance. The collar takes its geometry as
# its only parameter and its ID on a port, so collars of one geometry
# elaborate to equal bodies once their private names are numbered per module.
# Each group is merged into one module and mapped once.
proc hmb_merge_collars { scratch } {
  set collars [hmb_list_modules hmb_collar\$*]
  set index 0
  foreach module $collars {
    yosys chtype -map $module hmb_collar_instance_$index
    yosys rename $module hmb_collar_instance_$index
    incr index
  }
  yosys rename -enumerate hmb_collar_instance_*

  set variants [dict create]
  set merged 0
  for {set instance 0} {$instance < $index} {incr instance} {
    set name hmb_collar_instance_$instance
    yosys select $name
    yosys write_rtlil -selected $scratch
    yosys select -clear
    set handle [open $scratch r]
    set text [read $handle]
    close $handle
    set body [string range $text [string first "\nmodule " $text] end]
    set body [string range $body [string first "\n" $body 1] end]
    if { [dict exists $variants $body] } {
      yosys chtype -map $name [dict get $variants $body]
      yosys delete $name
      incr merged
    } else {
      dict set variants $body $name
    }
  }

  set variant 0
  foreach name [dict values $variants] {
    yosys chtype -map $name hmb_unit_collar_$variant
    yosys rename $name hmb_unit_collar_$variant
    yosys setattr -mod -set keep_hierarchy 1 hmb_unit_collar_$variant
    incr variant
  }
  puts "hmb: $index collars in $variant variants, $merged merged"
}

hmb_merge_collars $::env(OBJECTS_DIR)/hmb_collar.il

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------
# The unit modules keep their hierarchy through mapping, so that ABC maps one
# unit at a time. They are renamed after the unit.
proc hmb_keep_unit { pattern name } {
  set modules [hmb_list_modules $pattern]
  if { [llength $modules] != 1 } {
    error "hmb: [llength $modules] modules match $pattern"
  }
  set module [lindex $modules 0]
  yosys chtype -map $module $name
  yosys rename $module $name
  yosys setattr -mod -set keep_hierarchy 1 $name
}

set kept_units {
  hmb_tbus\$*  hmb_unit_tbus
  hmb_sched\$* hmb_unit_sched
  hmb_seq\$*   hmb_unit_seq
  hmb_ra2\$*   hmb_unit_ra2
  hmb_rrf\$*   hmb_unit_rrf
  hmb_rdist\$* hmb_unit_rdist
  hmb_apb\$*   hmb_unit_apb
  hmb_csr\$*   hmb_unit_csr
  hmb_tap\$*   hmb_unit_tap
  hmb_fuse\$*  hmb_unit_fuse
  hmb_flog\$*  hmb_unit_flog
}
foreach {pattern name} $kept_units {
  if { [llength [hmb_list_modules $pattern]] > 0 } {
    hmb_keep_unit $pattern $name
  }
}

# -----------------------------------------------------------------------------
# Flattening
# -----------------------------------------------------------------------------
# The RA1 slices drive their own element of the fault and slot interface
# arrays, which their module ports do not express, so they are flattened with
# the glue and cut out again below.
flatten
setundef -undriven -zero

# A constant table read with a variable index, such as the descriptor table,
# is read in as a ROM. It is mapped to logic here, as synthesis would do later,
# so that the flow's memory limit applies to RAMs alone, which must be macros.
memory_collect
memory_map t:\$mem_v2 r:WR_PORTS=0 %i

# -----------------------------------------------------------------------------
# RA1 slices
# -----------------------------------------------------------------------------
# submod leaves behind the connections between two named wires of a net, so
# the glue wires lose their names and each net is left with one wire.
set top $::env(DESIGN_NAME)
yosys rename -hide $top/w:*
opt_clean -purge

# Brackets are matched with ? because they are pattern characters.
for {set slot 0} {$slot < 8} {incr slot} {
  select -set unit $top/c:*u_ctrl.*g_ra1?${slot}?.u_ra1.*
  if { [llength [tee -q -s result.string select -list @unit]] > 0 } {
    submod -name hmb_unit_ra1_$slot @unit
    setattr -mod -set keep_hierarchy 1 hmb_unit_ra1_$slot
  }
  select -clear
}

# A net driven from two units would show here, before mapping.
check -assert
