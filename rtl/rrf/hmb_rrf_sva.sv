// =============================================================================
// hmb_rrf_sva.sv : repair register file port checks
// =============================================================================

module hmb_rrf_sva
  import hmb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 5
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               clear_active,
    input logic                               rrf_ready,
    input logic [NUM_PORTS-1:0]               req_vec,
    input logic [NUM_PORTS-1:0]               we_vec,
    input logic [NUM_PORTS-1:0][COLLAR_W-1:0] addr_vec,
    input logic [NUM_PORTS-1:0]               gnt_vec,
    input logic [NUM_PORTS-1:0]               rvalid_vec
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Arbiter
  // ===========================================================================
  a_grant_onehot :
  assert property ($onehot0(gnt_vec));

  a_grant_has_request :
  assert property ((gnt_vec & ~req_vec) == '0);

  a_no_grant_in_clear :
  assert property (clear_active |-> gnt_vec == '0);

  a_ready_after_clear :
  assert property (rrf_ready == !clear_active);

  // ===========================================================================
  // Requester protocol
  // ===========================================================================
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_hold_request :
    assert property (req_vec[p] && !gnt_vec[p] |=> req_vec[p]);

    a_hold_command :
    assert property (req_vec[p] && !gnt_vec[p] |=> $stable(we_vec[p]) && $stable(addr_vec[p]));

    a_read_return :
    assert property (gnt_vec[p] && !we_vec[p] |-> ##2 rvalid_vec[p]);

    a_return_has_read :
    assert property (rvalid_vec[p] |-> $past(gnt_vec[p] && !we_vec[p], 2));
  end

endmodule

bind hmb_rrf hmb_rrf_sva #(
    .NUM_PORTS(NUM_PORTS)
) u_rrf_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear_active(clear_active),
    .rrf_ready   (rrf_ready),
    .req_vec     (req_vec),
    .we_vec      (we_vec),
    .addr_vec    (addr_vec),
    .gnt_vec     (gnt_vec),
    .rvalid_vec  (rvalid_vec)
);
