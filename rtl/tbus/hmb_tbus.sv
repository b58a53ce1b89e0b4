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
  // Root merge
  // ===========================================================================
  // The slot lanes go to the branches without a root register. The fail
  // words come back through two registered merge levels, MERGE_FAN leaves
  // and then the groups, so no OR spans all the leaves in one cycle. Only the
  // valid and last bits are reset, and a word enters an OR only with one of
  // them set.
  localparam int unsigned FAIL_BITS = $bits(fail_t);
  localparam int unsigned CTRL_W = 2;
  localparam int unsigned FAIL_DATA_W = FAIL_BITS - CTRL_W;
  localparam int unsigned MERGE_FAN = 4;
  localparam int unsigned NUM_GROUPS = (NUM_LEAVES + MERGE_FAN - 1) / MERGE_FAN;

  fail_t [NUM_LEAVES-1:0][  NUM_SLOTS-1:0]                  leaf_fail;
  fail_t [NUM_GROUPS-1:0][  NUM_SLOTS-1:0]                  group_merge;
  logic  [NUM_GROUPS-1:0][  NUM_SLOTS-1:0][     CTRL_W-1:0] group_ctrl_q;
  logic  [NUM_GROUPS-1:0][  NUM_SLOTS-1:0][FAIL_DATA_W-1:0] group_data_q;
  fail_t [NUM_GROUPS-1:0][  NUM_SLOTS-1:0]                  group_fail;
  fail_t [ NUM_SLOTS-1:0]                                   root_merge;
  logic  [ NUM_SLOTS-1:0][     CTRL_W-1:0]                  root_ctrl_q;
  logic  [ NUM_SLOTS-1:0][FAIL_DATA_W-1:0]                  root_data_q;

  // first level, MERGE_FAN leaves per group
  always_comb begin
    group_merge = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        for (int l = g * MERGE_FAN; l < (g + 1) * MERGE_FAN && l < NUM_LEAVES; l++) begin
          if (leaf_fail[l][s].valid || leaf_fail[l][s].last) begin
            group_merge[g][s] = group_merge[g][s] | leaf_fail[l][s];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_ctrl_q <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          group_ctrl_q[g][s] <= group_merge[g][s][FAIL_BITS-1-:CTRL_W];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        group_data_q[g][s] <= group_merge[g][s][FAIL_DATA_W-1:0];
      end
    end
  end

  // second level, all groups
  always_comb begin
    root_merge = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        group_fail[g][s] = {group_ctrl_q[g][s], group_data_q[g][s]};
        if (group_fail[g][s].valid || group_fail[g][s].last) begin
          root_merge[s] = root_merge[s] | group_fail[g][s];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_ctrl_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        root_ctrl_q[s] <= root_merge[s][FAIL_BITS-1-:CTRL_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      root_data_q[s] <= root_merge[s][FAIL_DATA_W-1:0];
    end
  end

  cmd_t [NUM_SLOTS-1:0] lane_cmd;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_lane
    assign lane_cmd[s]   = lanes.cmd[s];
    assign lanes.fail[s] = {root_ctrl_q[s], root_data_q[s]};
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
        .lane_cmd (lane_cmd),
        .lane_fail(leaf_fail[l]),
        .hop_cmd  (hop_cmd[FIRST+COUNT-1:FIRST]),
        .hop_fail (hop_fail[FIRST+COUNT-1:FIRST])
    );
  end

endmodule
