// =============================================================================
// hmb_ctrl_sva.sv : controller status port checker
// =============================================================================

module hmb_ctrl_sva
  import hmb_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              busy,
    input logic              take,
    input logic              req_write,
    input logic              req_err,
    input logic [REG_AW-1:2] req_index,
    input logic [      31:0] rdata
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
  // The BUSY bit answered to a STATUS read, APB or TAP, must equal the busy
  // pin in the cycle the read was taken. The pin and the status word are
  // built in different units, and the read path sits between them.
  logic status_read;

  assign status_read = take && !req_write && !req_err && (req_index == REG_STATUS[REG_AW-1:2]);

  a_busy_status :
  assert property (status_read |=> rdata[STAT_BUSY] == $past(busy));

endmodule

bind hmb_ctrl hmb_ctrl_sva u_ctrl_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .busy     (busy),
    .take     (u_csr.take),
    .req_write(u_csr.req_write),
    .req_err  (u_csr.req_err),
    .req_index(u_csr.req_addr[hmb_pkg::REG_AW-1:2]),
    .rdata    (u_csr.rdata_q)
);
