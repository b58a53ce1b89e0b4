// =============================================================================
// hmb_pnr_tbus.sv : plain-port layout wrapper of the test bus
// =============================================================================

module hmb_pnr_tbus
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // slot lanes
    input  cmd_t  [NUM_SLOTS-1:0] lane_cmd,
    output fail_t [NUM_SLOTS-1:0] lane_fail,

    // collar hops
    output cmd_t  [NUM_COLLARS-1:0] hop_cmd,
    input  fail_t [NUM_COLLARS-1:0] hop_fail
);

  hmb_tbus_if #(.NUM_SLOTS(NUM_SLOTS)) lanes ();
  hmb_collar_bus_if #(.NUM_COLLARS(NUM_COLLARS)) hops ();

  // slot lanes
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_lane
    assign lanes.cmd[s] = lane_cmd[s];
    assign lane_fail[s] = lanes.fail[s];
  end

  // collar hops
  for (genvar c = 0; c < NUM_COLLARS; c++) begin : g_hop
    assign hop_cmd[c]   = hops.cmd[c];
    assign hops.fail[c] = hop_fail[c];
  end

  hmb_tbus u_tbus (
      .clk  (clk),
      .rst_n(rst_n),
      .lanes(lanes.bus),
      .hops (hops.bus)
  );

endmodule
