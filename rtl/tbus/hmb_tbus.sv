// =============================================================================
// hmb_tbus.sv : test bus broadcast and fail return tree
// =============================================================================

module hmb_tbus
  import hmb_pkg::*;
  import hmb_build_pkg::*;
  import hmb_tbus_pkg::*;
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
  // them set. Each level keeps the bits of its widest memory.
  localparam int unsigned CTRL_W = 2;
  localparam int unsigned MERGE_FAN = 4;
  localparam int unsigned NUM_GROUPS = (NUM_LEAVES + MERGE_FAN - 1) / MERGE_FAN;
  localparam int unsigned GROUP_COLLARS = MERGE_FAN * LEAF_FANOUT;
  localparam int unsigned ROOT_W = widest_collar(0, NUM_COLLARS);

  typedef struct packed {
    logic                valid;
    logic                last;
    logic [COLLAR_W-1:0] collar;
    logic [TAG_W-1:0]    tag;
    logic [ROOT_W-1:0]   bits;
  } root_fail_t;

  localparam int unsigned ROOT_BITS = $bits(root_fail_t);
  localparam int unsigned ROOT_DATA_W = ROOT_BITS - CTRL_W;

  fail_t      [NUM_LEAVES-1:0][  NUM_SLOTS-1:0] leaf_fail;
  root_fail_t [NUM_GROUPS-1:0][  NUM_SLOTS-1:0] group_fail;
  root_fail_t [ NUM_SLOTS-1:0]                  root_merge;
  logic       [ NUM_SLOTS-1:0][     CTRL_W-1:0] root_ctrl_q;
  logic       [ NUM_SLOTS-1:0][ROOT_DATA_W-1:0] root_data_q;

  // first level, MERGE_FAN leaves per group
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    localparam int unsigned GROUP_W = widest_collar(g * GROUP_COLLARS, GROUP_COLLARS);

    typedef struct packed {
      logic                valid;
      logic                last;
      logic [COLLAR_W-1:0] collar;
      logic [TAG_W-1:0]    tag;
      logic [GROUP_W-1:0]  bits;
    } group_fail_t;

    localparam int unsigned GROUP_BITS = $bits(group_fail_t);
    localparam int unsigned GROUP_DATA_W = GROUP_BITS - CTRL_W;

    group_fail_t [NUM_SLOTS-1:0]                   merge;
    logic        [NUM_SLOTS-1:0][      CTRL_W-1:0] ctrl_q;
    logic        [NUM_SLOTS-1:0][GROUP_DATA_W-1:0] data_q;
    group_fail_t [NUM_SLOTS-1:0]                   registered;
    logic                                          unused_bits;

    // leaf bits above GROUP_W are zero
    always_comb begin
      merge       = '0;
      unused_bits = 1'b0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        for (int l = g * MERGE_FAN; l < (g + 1) * MERGE_FAN && l < NUM_LEAVES; l++) begin
          unused_bits = unused_bits ^ (^leaf_fail[l][s].bits);
          if (leaf_fail[l][s].valid || leaf_fail[l][s].last) begin
            merge[s] = merge[s] | {
              leaf_fail[l][s].valid,
              leaf_fail[l][s].last,
              leaf_fail[l][s].collar,
              leaf_fail[l][s].tag,
              leaf_fail[l][s].bits[GROUP_W-1:0]
            };
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ctrl_q <= '0;
      end else begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          ctrl_q[s] <= merge[s][GROUP_BITS-1-:CTRL_W];
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        data_q[s] <= merge[s][GROUP_DATA_W-1:0];
      end
    end

    for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_out
      assign registered[s] = {ctrl_q[s], data_q[s]};
      assign group_fail[g][s] = {
        ctrl_q[s], registered[s].collar, registered[s].tag, ROOT_W'(registered[s].bits)
      };
    end
  end

  // second level, all groups
  always_comb begin
    root_merge = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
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
        root_ctrl_q[s] <= root_merge[s][ROOT_BITS-1-:CTRL_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      root_data_q[s] <= root_merge[s][ROOT_DATA_W-1:0];
    end
  end

  cmd_t       [NUM_SLOTS-1:0] lane_cmd;
  root_fail_t [NUM_SLOTS-1:0] root_fail;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_lane
    assign lane_cmd[s] = lanes.cmd[s];
    assign root_fail[s] = {root_ctrl_q[s], root_data_q[s]};
    assign lanes.fail[s] = {
      root_ctrl_q[s], root_fail[s].collar, root_fail[s].tag, DATA_W'(root_fail[s].bits)
    };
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
