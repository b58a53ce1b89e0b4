# =============================================================================
# canonicalize.tcl : flow hook after the design is read
# =============================================================================

source [file join [file dirname [info script]] slang_fix.tcl]

hmb_drop_undriven_markers $::env(OBJECTS_DIR)/hmb_markers.il
flatten
setundef -undriven -zero

# A constant table read with a variable index, such as the descriptor table,
# is read in as a ROM. It is mapped to logic here, as synthesis would do later,
# so that the flow's memory limit applies to RAMs alone, which must be macros.
memory_collect
memory_map t:\$mem_v2 r:WR_PORTS=0 %i
