// =============================================================================
// hmb.vlt : Verilator lint waivers
// =============================================================================

`verilator_config

// Shared constants serve every unit and every build, so each build leaves
// some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hmb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/build/*/hmb_build_pkg.sv"

// Symbols that clash with C++ words are renamed in the generated model, so
// the clash has no effect on the design.
lint_off -rule SYMRSVDWORD

// The TAP and the fuse controller are not in this release. Their inputs stay
// on the controller ports so that the port list does not change.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hmb_ctrl.sv" -match "*'tck'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hmb_ctrl.sv" -match "*'trst_n'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hmb_ctrl.sv" -match "*'tms'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hmb_ctrl.sv" -match "*'tdi'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hmb_ctrl.sv" -match "*'efuse_rvalid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hmb_ctrl.sv" -match "*'efuse_rdata'*"
