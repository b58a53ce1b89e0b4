// =============================================================================
// hmb_flog.sv : diagnostic fail log
// =============================================================================

module hmb_flog
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hmb_slot_if.flog  slot,
    hmb_afail_if.dst  afail,
    hmb_diag_if.flog  diag
);

endmodule
