// =============================================================================
// hmb_access_sva.sv : APB slave protocol and register bus checks
// =============================================================================

module hmb_access_sva
  import hmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [REG_AW-1:0] paddr,
    input logic [      31:0] pwdata,
    input logic              pready,
    input logic              pslverr,

    // register bus master side
    input logic              req,
    input logic              write,
    input logic [REG_AW-1:0] addr,
    input logic [      31:0] wdata,
    input logic [       3:0] wstrb,
    input logic              ack
);

  // ===========================================================================
  // Reset
  // ===========================================================================
  // No transfer completes while the slave is in reset.
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  default clocking cb @(posedge clk);
  endclocking

  // The checks wait for the first reset. An initial block gives the flag its
  // start value, because a random power-up 1 would enable them before it.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= reset_seen | ~rst_n;

  default disable iff (!rst_n || !reset_seen);

  // ===========================================================================
  // APB4 master rules
  // ===========================================================================
  a_setup_then_access :
  assert property (psel && !penable |=> psel && penable);

  a_access_held :
  assert property (psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr, pwdata}
  ));

  // ===========================================================================
  // APB4 slave answers
  // ===========================================================================
  a_ready_in_access :
  assert property (pready |-> psel && penable);

  a_error_with_ready :
  assert property (pslverr |-> pready);

  // at least one wait state
  a_one_wait_state :
  assert property (psel && !penable ##1 psel && penable |-> !pready);

  // ===========================================================================
  // Register bus handshake
  // ===========================================================================
  a_req_held :
  assert property (req && !ack |=> req && $stable({write, addr, wdata, wstrb}));

  a_ack_with_req :
  assert property (ack |-> req);

  a_ack_single :
  assert property (ack |=> !ack);

  a_req_drops :
  assert property (ack |=> !req);

endmodule

bind hmb_apb hmb_access_sva u_access_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pready (pready),
    .pslverr(pslverr),
    .req    (regs.req),
    .write  (regs.write),
    .addr   (regs.addr),
    .wdata  (regs.wdata),
    .wstrb  (regs.wstrb),
    .ack    (regs.ack)
);
