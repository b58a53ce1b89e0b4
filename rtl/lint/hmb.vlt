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

// With TAP_EN or FUSE_EN at 0 the TAP or fuse inputs are not read. They stay
// on the controller ports so that the port list does not change.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hmb_ctrl.sv" -match "*'tck'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hmb_ctrl.sv" -match "*'trst_n'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hmb_ctrl.sv" -match "*'tms'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hmb_ctrl.sv" -match "*'tdi'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hmb_ctrl.sv" -match "*'efuse_rvalid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hmb_ctrl.sv" -match "*'efuse_rdata'*"

// The TAP crossing checker disables its properties with the tck reset, and
// the linter counts that as a synchronous use. In the design the tck reset
// drives asynchronous resets only.
lint_off -rule SYNCASYNCNET -file "*rtl/access/hmb_tap.sv" -match "*tap_rst_n*"
