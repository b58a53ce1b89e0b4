// =============================================================================
// hmb_tap.sv : IEEE 1149.1 TAP with register access
// =============================================================================

module hmb_tap
  import hmb_pkg::*;
(
    // clk side
    input logic clk,
    input logic rst_n,

    hmb_reg_if.master regs,

    // TAP
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en
);

endmodule
