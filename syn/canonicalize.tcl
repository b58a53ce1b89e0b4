# =============================================================================
# canonicalize.tcl : flow hook after the design is read
# =============================================================================

source [file join [file dirname [info script]] slang_fix.tcl]

hmb_drop_undriven_markers $::env(OBJECTS_DIR)/hmb_markers.il
flatten
setundef -undriven -zero
