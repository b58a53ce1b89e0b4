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

  // The checks wait for the first reset. An initial block gives the flag its
  // start value, because a random power-up 1 would enable them before it.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= reset_seen | ~rst_n;

  default disable iff (!rst_n || !reset_seen);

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
