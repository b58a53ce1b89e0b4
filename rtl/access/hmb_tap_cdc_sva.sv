// =============================================================================
// hmb_tap_cdc_sva.sv : TAP crossing handshake checks
// =============================================================================

module hmb_tap_cdc_sva
  import hmb_pkg::*;
(
    // tck side
    input logic              tck,
    input logic              tap_rst_n,
    input logic              cancel,
    input logic              start,
    input logic              req_tck,
    input logic              ack_tck,
    input logic              write_tck,
    input logic [REG_AW-1:0] addr_tck,
    input logic [      31:0] wdata_tck,

    // clk side
    input logic              clk,
    input logic              rst_n,
    input logic              req_clk,
    input logic              ack_clk,
    input logic              ack_state,
    input logic              idle,
    input logic              settled,
    input logic              armed,
    input logic              accept,
    input logic              refuse,
    input logic [      31:0] answer_rdata,
    input logic              answer_err,
    input logic              bus_req,
    input logic              bus_write,
    input logic [REG_AW-1:0] bus_addr,
    input logic [      31:0] bus_wdata,
    input logic [       3:0] bus_wstrb,
    input logic              bus_ack
);

  // The checks of each side wait for that side's first reset, which on the
  // tck side can be Test-Logic-Reset alone. An initial block gives each flag
  // its start value, because a random power-up 1 would enable them before it.
  logic tck_reset_seen;
  logic reset_seen;
  initial tck_reset_seen = 1'b0;
  initial reset_seen = 1'b0;
  always @(posedge tck) tck_reset_seen <= tck_reset_seen | ~tap_rst_n | cancel;
  always @(posedge clk) reset_seen <= reset_seen | ~rst_n;

  // ===========================================================================
  // tck side: request
  // ===========================================================================
  // request and its fields held until the acknowledge is seen or a cancel
  a_req_held :
  assert property (@(posedge tck) disable iff (!tap_rst_n || !tck_reset_seen)
      req_tck && !ack_tck && !cancel |=> req_tck && $stable(
      {write_tck, addr_tck, wdata_tck}
  ));

  // a new request waits for the acknowledge of the last one to fall
  a_req_after_ack_low :
  assert property (@(posedge tck) disable iff (!tap_rst_n || !tck_reset_seen) !req_tck && ack_tck |=> !req_tck);

  a_start_idle :
  assert property (@(posedge tck) disable iff (!tap_rst_n || !tck_reset_seen) start |-> !req_tck && !ack_tck);

  a_req_drop :
  assert property (@(posedge tck) disable iff (!tap_rst_n || !tck_reset_seen) req_tck && ack_tck |=> !req_tck);

  // ===========================================================================
  // clk side: acknowledge
  // ===========================================================================
  // acknowledge only to a request
  a_ack_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !ack_clk ##1 ack_clk |-> $past(
      req_clk
  ));

  a_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ack_clk && req_clk |=> ack_clk);

  a_ack_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ack_clk && !req_clk |=> !ack_clk);

  a_answer_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ack_clk ##1 ack_clk |-> $stable(
      {answer_rdata, answer_err}
  ));

  a_accept_armed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      accept |-> armed && req_clk && !ack_clk);

  // a request still high when the synchronizer settles is refused
  a_refuse_unarmed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      refuse |-> settled && !armed && req_clk && !ack_clk);

  a_refuse_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      refuse |=> ack_clk && answer_err && answer_rdata == '0);

  // no wait on a request that is seen while idle
  a_req_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      idle && settled && req_clk |-> accept || refuse);

  a_armed_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) armed |-> settled);

  a_armed_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) armed |=> armed);

  // the acknowledge flop follows the transfer state, without a decode
  a_ack_flop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ack_clk == ack_state);

  // ===========================================================================
  // clk side: one answer per request
  // ===========================================================================
  // A request is one high phase of the synchronized request, so it is taken,
  // by an accept or a refusal, at most once before it has been seen low, and
  // only a taken request is acknowledged.
  logic taken_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
    end else if (accept || refuse) begin
      taken_q <= 1'b1;
    end else if (!req_clk) begin
      taken_q <= 1'b0;
    end
  end

  a_accept_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      accept || refuse |-> !taken_q);

  a_ack_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ack_clk |-> taken_q);

  // ===========================================================================
  // clk side: register bus master
  // ===========================================================================
  a_bus_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bus_req && !bus_ack |=> bus_req && $stable(
      {bus_write, bus_addr, bus_wdata, bus_wstrb}
  ));

  a_bus_ack_req :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bus_ack |-> bus_req);

  a_bus_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bus_ack |=> !bus_req);

  // one access in flight: no bus request while the acknowledge is up
  a_bus_one :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ack_clk |-> !bus_req);

endmodule

bind hmb_tap_cdc hmb_tap_cdc_sva u_tap_cdc_sva (
    .tck         (tck),
    .tap_rst_n   (tap_rst_n),
    .cancel      (cancel),
    .start       (start),
    .req_tck     (req_tck_q),
    .ack_tck     (ack_tck),
    .write_tck   (write_tck_q),
    .addr_tck    (addr_tck_q),
    .wdata_tck   (wdata_tck_q),
    .clk         (clk),
    .rst_n       (rst_n),
    .req_clk     (req_clk),
    .ack_clk     (ack_clk_q),
    .ack_state   (state_q == XFER_ACK),
    .idle        (state_q == XFER_IDLE),
    .settled     (settled),
    .armed       (armed_q),
    .accept      (accept),
    .refuse      (refuse),
    .answer_rdata(answer_rdata_q),
    .answer_err  (answer_err_q),
    .bus_req     (regs.req),
    .bus_write   (regs.write),
    .bus_addr    (regs.addr),
    .bus_wdata   (regs.wdata),
    .bus_wstrb   (regs.wstrb),
    .bus_ack     (regs.ack)
);
