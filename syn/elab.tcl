# =============================================================================
# elab.tcl : Yosys elaboration and structural checks of one build
# =============================================================================

source [file join [file dirname [info script]] slang_fix.tcl]

set build $::env(HMB_BUILD)
set out $::env(HMB_ELAB_OUT)
set x_check $::env(HMB_X_CHECK)

# The macro variant reads the macro models as black boxes, as synthesis does.
proc hmb_read_args { variant } {
  set args {}
  if { $variant eq "macro" } {
    lappend args -D HMB_RAM_MACROS
    foreach model [lsort [glob rtl/common/macros/*.sv]] {
      lappend args $model --blackboxed-module [file rootname [file tail $model]]
    }
  }
  return $args
}

# -----------------------------------------------------------------------------
# Structural checks
# -----------------------------------------------------------------------------
proc hmb_check_structure { build variant out } {
  yosys design -reset
  yosys read_slang {*}[hmb_read_args $variant] --top hmb_top -f rtl/hmb_${build}.f
  yosys hierarchy -check -top hmb_top
  yosys proc
  yosys flatten

  # loops, multiple drivers and latches
  yosys check -assert -nolatches
  yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_DLATCHSR_* t:\$_SR_*

  # read_slang ties every bit without a driver to x through a $buf cell, so
  # check never sees it. Those buffers are listed from the RTLIL instead.
  yosys select t:\$buf
  yosys write_rtlil -selected ${out}/${build}_${variant}_buf.il
  yosys select -clear

  set undriven {}
  set x_input 0
  set handle [open ${out}/${build}_${variant}_buf.il r]
  while { [gets $handle line] >= 0 } {
    set line [string trim $line]
    if { [string match "cell *" $line] } {
      set x_input 0
    } elseif { [regexp {^connect \\A .*[0-9]+'[01xz]*x} $line] } {
      set x_input 1
    } elseif { $x_input && [regexp {^connect \\Y (.*)$} $line -> net] } {
      lappend undriven $net
    }
  }
  close $handle

  foreach net $undriven {
    puts "undriven: $net"
  }
  if { [llength $undriven] > 0 } {
    error "[llength $undriven] undriven nets in build ${build} ($variant)"
  }
}

# -----------------------------------------------------------------------------
# Constant x
# -----------------------------------------------------------------------------
# Synthesis takes an x constant as a free choice, so logic behind an array
# index past the end, an incomplete case or function, or an empty slice can be
# removed. Every x constant that reaches a cell fails the build. The design is
# read per module, because the mux tree optimizer gives up on the flat test
# build. Enable and reset extraction stay off, since they put x on the hold
# input of a flop. An x on a mux input passes only where a SAT proof over the
# select logic, cut at the registers, shows that the input is never selected,
# which is the case for the default of a complete case. A function that
# returns early leaves x behind its return that no such proof removes, so
# functions assign one result and return it at the end.

# Bits of an RTLIL sigspec, least significant first, each a wire name and
# index or a constant bit
proc hmb_bits { text widths } {
  set tokens [regexp -all -inline {\S+} [string map {"{" " " "}" " "} $text]]
  set chunks {}
  for {set i 0} {$i < [llength $tokens]} {incr i} {
    set token [lindex $tokens $i]
    if { [regexp {^([0-9]+)'([01xzm-]*)$} $token -> width value] } {
      set chunk {}
      foreach bit [lreverse [split $value ""]] {
        lappend chunk [list "" $bit]
      }
      lappend chunks $chunk
      continue
    }
    set next [lindex $tokens [expr {$i + 1}]]
    if { [regexp {^\[([0-9]+)\]$} $next -> low] } {
      set high $low
      incr i
    } elseif { [regexp {^\[([0-9]+):([0-9]+)\]$} $next -> high low] } {
      incr i
    } elseif { [dict exists $widths $token] } {
      set low 0
      set high [expr {[dict get $widths $token] - 1}]
    } else {
      error "hmb: no width for $token"
    }
    set chunk {}
    for {set bit $low} {$bit <= $high} {incr bit} {
      lappend chunk [list $token $bit]
    }
    lappend chunks $chunk
  }
  set bits {}
  foreach chunk [lreverse $chunks] {
    lappend bits {*}$chunk
  }
  return $bits
}

# bits in the command syntax of sat, most significant first
proc hmb_signal { bits } {
  set parts {}
  foreach bit [lreverse $bits] {
    lassign $bit name index
    if { $name eq "" } {
      lappend parts "1'b$index"
    } else {
      lappend parts "${name}\[$index\]"
    }
  }
  return [join $parts ","]
}

# true when SAT shows that the select bits never take the given value
proc hmb_never { module name select value scratch } {
  set width [llength $select]
  set other [string map {0 1 1 0} $value]
  yosys cd $module
  yosys select -set hmb_x_cone c:$name %ci:+\[S\] c:$name %d %ci*:-\[Q,DATA,RD_DATA\]
  yosys tee -q -o $scratch sat -ignore-unknown-cells -timeout 30 \
    -set [hmb_signal $select] ${width}'b$value -prove [hmb_signal $select] ${width}'b$other @hmb_x_cone
  yosys cd
  set handle [open $scratch r]
  set proved [regexp {SAT proof finished - no model found: SUCCESS!} [read $handle]]
  close $handle
  return $proved
}

# the named nets nearest behind a cell, for the report
proc hmb_named_net { module name } {
  yosys cd $module
  set result "no named net"
  for {set depth 1} {$depth <= 8} {incr depth} {
    set nets {}
    foreach object [split [string trim [yosys tee -q -s result.string \
                                          select -list c:$name %co$depth w:* %i]] "\n"] {
      set net [string range $object [expr {[string first "/" $object] + 1}] end]
      if { $net ne "" && ![string match "\$*" $net] } {
        lappend nets $net
      }
    }
    if { [llength $nets] > 0 } {
      set result [join [lrange [lsort $nets] 0 2] ", "]
      break
    }
  }
  yosys cd
  return $result
}

proc hmb_check_x { build variant out } {
  yosys design -reset
  yosys read_slang --keep-hierarchy {*}[hmb_read_args $variant] --top hmb_top -f rtl/hmb_${build}.f
  yosys hierarchy -check -top hmb_top
  hmb_drop_undriven_markers ${out}/${build}_${variant}_markers.il
  yosys proc
  yosys opt -nodffe -nosdff

  # Every x bit gets its own free driver, whose readers are then written out
  # with the wires around them.
  yosys setundef -anyconst
  yosys opt_clean
  yosys select t:\$anyconst %co:+\[Y\] %co %x
  yosys write_rtlil -selected ${out}/${build}_${variant}_x.il
  yosys select -clear

  set widths {}
  set cells {}
  set module ""
  set cell ""
  set src ""
  set handle [open ${out}/${build}_${variant}_x.il r]
  while { [gets $handle line] >= 0 } {
    set line [string trim $line]
    if { [regexp {^module (\S+)$} $line -> module] } {
      dict set widths $module {}
    } elseif { [regexp {^attribute \\src "(.*)"$} $line -> src] } {
    } elseif { [regexp {^wire (.*)$} $line -> declaration] } {
      set width 1
      regexp {width ([0-9]+)} $declaration -> width
      regexp {(\S+)$} $declaration -> wire
      dict set widths $module $wire $width
      set src ""
    } elseif { [regexp {^cell (\S+) (\S+)$} $line -> type name] } {
      set cell [dict create module $module type $type name $name src $src params {} ports {}]
      set src ""
    } elseif { $cell ne "" && [regexp {^parameter \\(\S+) (.*)$} $line -> key value] } {
      dict set cell params $key $value
    } elseif { $cell ne "" && [regexp {^connect \\(\S+) (.*)$} $line -> port value] } {
      dict set cell ports $port $value
    } elseif { $line eq "end" && $cell ne "" } {
      lappend cells $cell
      set cell ""
    }
  }
  close $handle

  # x bits per module
  set sources {}
  foreach cell $cells {
    if { [dict get $cell type] eq "\$anyconst" } {
      set module [dict get $cell module]
      foreach bit [hmb_bits [dict get $cell ports Y] [dict get $widths $module]] {
        dict set sources $module $bit 1
      }
    }
  }

  set found {}
  set read {}
  set proved 0
  set index 0
  foreach cell $cells {
    set module [dict get $cell module]
    set type [dict get $cell type]
    set name [dict get $cell name]
    if { $type eq "\$anyconst" || ![dict exists $sources $module] } {
      continue
    }
    set module_widths [dict get $widths $module]
    set module_sources [dict get $sources $module]
    dict for {port value} [dict get $cell ports] {
      set positions {}
      set position 0
      foreach bit [hmb_bits $value $module_widths] {
        if { [dict exists $module_sources $bit] } {
          lappend positions $position
          dict set read $module $bit 1
        }
        incr position
      }
      if { [llength $positions] == 0 } {
        continue
      }

      # the clock of an asynchronous read port is unused
      if { [string match "\$memrd*" $type] && $port eq "CLK" &&
           [dict get $cell params CLK_ENABLE] in {0 1'0 00000000000000000000000000000000} } {
        continue
      }

      # select values under which an x input is passed on
      set conditions {}
      if { $type in {$mux $pmux $bwmux} && $port in {A B} } {
        set select [hmb_bits [dict get $cell ports S] $module_widths]
        set width [llength [hmb_bits [dict get $cell ports Y] $module_widths]]
        foreach position $positions {
          if { $type eq "\$mux" } {
            set condition [list $select [expr { $port eq "A" ? 0 : 1 }]]
          } elseif { $type eq "\$pmux" && $port eq "A" } {
            set condition [list $select [string repeat 0 [llength $select]]]
          } elseif { $type eq "\$pmux" } {
            set condition [list [list [lindex $select [expr {$position / $width}]]] 1]
          } else {
            set condition [list [list [lindex $select $position]] [expr { $port eq "A" ? 0 : 1 }]]
          }
          dict set conditions $condition 1
        }
      }

      set passed [expr { [dict size $conditions] == 0 }]
      if { $name eq [dict get $cell name] } {
        incr index
        yosys cd $module
        yosys rename $name hmb_x_candidate_$index
        yosys cd
        set name hmb_x_candidate_$index
      }
      foreach condition [dict keys $conditions] {
        if { ![hmb_never $module $name [lindex $condition 0] [lindex $condition 1] \
                 ${out}/${build}_${variant}_sat.log] } {
          set passed 1
          break
        }
      }
      if { !$passed } {
        incr proved
        continue
      }
      lappend found "x constant: $type $port of [dict get $cell name] in $module\
        at [dict get $cell src] drives [hmb_named_net $module $name]"
    }
  }

  # x bits that drive a net and no cell of their module
  dict for {module bits} $sources {
    dict for {bit unused} $bits {
      if { ![dict exists $read $module $bit] } {
        lappend found "x constant: drives [lindex $bit 0] \[[lindex $bit 1]\] of $module"
      }
    }
  }

  foreach line $found {
    puts $line
  }
  if { [llength $found] > 0 } {
    error "[llength $found] x constants reach a cell in build ${build} ($variant)"
  }
  puts "elab ${build} ($variant): $proved x mux inputs never selected"
}

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# The structural checks read the plain RTL. The x check reads the plain RTL
# and the macro variant of syn/config.mk, module by module with SAT proofs,
# which takes far longer, so make elab runs it on the pnr build alone.
if { $x_check } {
  foreach variant {plain macro} {
    hmb_check_structure $build $variant $out
    hmb_check_x $build $variant $out
    puts "elab ${build} ($variant): no latch, loop, multiple driver, undriven net or x constant"
  }
} else {
  hmb_check_structure $build plain $out
  puts "elab ${build}: no latch, loop, multiple driver or undriven net"
}
