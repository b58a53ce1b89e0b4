// =============================================================================
// hmb_tbus.sv : test bus broadcast and fail return tree
// =============================================================================

module hmb_tbus
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          hmb_tbus_if.bus       lanes,
          hmb_collar_bus_if.bus hops
);

  // ===========================================================================
  // Root stage
  // ===========================================================================
  cmd_t  [ NUM_SLOTS-1:0]                root_cmd_q;
  fail_t [ NUM_SLOTS-1:0]                root_fail_q;
  fail_t [NUM_LEAVES-1:0][NUM_SLOTS-1:0] leaf_fail;
  fail_t [ NUM_SLOTS-1:0]                root_merge;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_cmd_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        root_cmd_q[s] <= lanes.cmd[s];
      end
    end
  end

  always_comb begin
    root_merge = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int l = 0; l < NUM_LEAVES; l++) begin
        root_merge[s] = root_merge[s] | leaf_fail[l][s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_fail_q <= '0;
    end else begin
      root_fail_q <= root_merge;
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_lane
    assign lanes.fail[s] = root_fail_q[s];
  end

  // ===========================================================================
  // Leaf nodes
  // ===========================================================================
  cmd_t  [NUM_COLLARS-1:0] hop_cmd;
  fail_t [NUM_COLLARS-1:0] hop_fail;

  for (genvar c = 0; c < NUM_COLLARS; c++) begin : g_hop
    assign hops.cmd[c] = hop_cmd[c];
    assign hop_fail[c] = hops.fail[c];
  end

  for (genvar l = 0; l < NUM_LEAVES; l++) begin : g_leaf
    localparam int unsigned FIRST = l * LEAF_FANOUT;
    localparam int unsigned COUNT = (FIRST + LEAF_FANOUT > NUM_COLLARS) ?
                                    NUM_COLLARS - FIRST : LEAF_FANOUT;

    hmb_tbus_leaf #(
        .LEAF (l),
        .FIRST(FIRST),
        .COUNT(COUNT)
    ) u_leaf (
        .clk      (clk),
        .rst_n    (rst_n),
        .lane_cmd (root_cmd_q),
        .lane_fail(leaf_fail[l]),
        .hop_cmd  (hop_cmd[FIRST+COUNT-1:FIRST]),
        .hop_fail (hop_fail[FIRST+COUNT-1:FIRST])
    );
  end

endmodule
