// =============================================================================
// hmb_tbus_tb.sv : test bus unit testbench harness
// =============================================================================

module hmb_tbus_tb
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic [  NUM_SLOTS-1:0][     CMD_BITS-1:0] lane_cmd,
    output logic [  NUM_SLOTS-1:0][$bits(fail_t)-1:0] lane_fail,
    output logic [NUM_COLLARS-1:0][     CMD_BITS-1:0] hop_cmd,
    input  logic [NUM_COLLARS-1:0][$bits(fail_t)-1:0] hop_fail
);

  hmb_tbus_if #(.NUM_SLOTS(NUM_SLOTS)) lanes ();
  hmb_collar_bus_if #(.NUM_COLLARS(NUM_COLLARS)) hops ();

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_lane
    assign lanes.cmd[s] = cmd_t'(lane_cmd[s]);
    assign lane_fail[s] = lanes.fail[s];
  end

  for (genvar c = 0; c < NUM_COLLARS; c++) begin : g_hop
    assign hop_cmd[c]   = hops.cmd[c];
    assign hops.fail[c] = fail_t'(hop_fail[c]);
  end

  hmb_tbus u_tbus (
      .clk  (clk),
      .rst_n(rst_n),
      .lanes(lanes.bus),
      .hops (hops.bus)
  );

endmodule
