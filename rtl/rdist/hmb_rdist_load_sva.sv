// =============================================================================
// hmb_rdist_load_sva.sv : load start checks
// =============================================================================

module hmb_rdist_load_sva (
    input logic clk,
    input logic rst_n,
    input logic power_on,
    input logic loading,
    input logic start,
    input logic rrf_ready,
    input logic sensed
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
  // Power-on load first
  // ===========================================================================
  a_power_on_after_sense :
  assert property (start && power_on |-> rrf_ready && sensed);

  a_power_on_held :
  assert property (power_on && !start |=> power_on);

  a_start_idle :
  assert property (start |-> !loading);

endmodule

bind hmb_rdist hmb_rdist_load_sva u_load_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .power_on (power_on),
    .loading  (loading),
    .start    (start),
    .rrf_ready(load.rrf_ready),
    .sensed   (fuse.sensed)
);
