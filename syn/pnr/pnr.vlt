// =============================================================================
// pnr.vlt : Verilator lint waivers of the layout wrappers
// =============================================================================

`verilator_config

// A wrapper elaborates one unit, so the constants of the other units'
// packages are not read.
lint_off -rule UNUSEDPARAM -file "*rtl/*/hmb_*_pkg.sv"

// A wrapper holds each interface for one unit's side only, so the members
// that the other side drives or reads are left open.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hmb_*_if.sv"
