// =============================================================================
// hmb_ctrl_sva.sv : controller status port checker
// =============================================================================

module hmb_ctrl_sva (
    input logic clk,
    input logic rst_n,
    input logic busy,
    input logic status_busy
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Busy port against STATUS.BUSY
  // ===========================================================================
  a_busy_status :
  assert property (busy == status_busy);

endmodule

bind hmb_ctrl hmb_ctrl_sva u_ctrl_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .busy       (busy),
    .status_busy(u_csr.status_word[hmb_pkg::STAT_BUSY])
);
