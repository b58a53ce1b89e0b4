// =============================================================================
// hmb_tbus_leaf.sv : lane select and fail merge for one leaf
// =============================================================================

module hmb_tbus_leaf
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter int unsigned LEAF  = 0,
    parameter int unsigned FIRST = 0,
    parameter int unsigned COUNT = 1
) (
    input logic clk,
    input logic rst_n,

    // root side
    input  cmd_t  [NUM_SLOTS-1:0] lane_cmd,
    output fail_t [NUM_SLOTS-1:0] lane_fail,

    // collar side
    output cmd_t  [COUNT-1:0] hop_cmd,
    input  fail_t [COUNT-1:0] hop_fail
);

  localparam int unsigned BRANCH = branch_stages(LEAF);
  localparam int unsigned FAIL_BITS = $bits(fail_t);

  // ===========================================================================
  // Shared branch, all lanes
  // ===========================================================================
  cmd_t  [NUM_SLOTS-1:0] branch_cmd;
  fail_t [NUM_SLOTS-1:0] merge_q;

  hmb_tbus_delay #(
      .WIDTH(NUM_SLOTS * CMD_BITS),
      .DEPTH(BRANCH)
  ) u_branch_cmd (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (lane_cmd),
      .out_data(branch_cmd)
  );

  hmb_tbus_delay #(
      .WIDTH(NUM_SLOTS * FAIL_BITS),
      .DEPTH(BRANCH)
  ) u_branch_fail (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (merge_q),
      .out_data(lane_fail)
  );

  // ===========================================================================
  // Per-collar lane select and last hop
  // ===========================================================================
  logic  [COUNT-1:0][NUM_SLOTS-1:0] hit;
  logic  [COUNT-1:0][NUM_SLOTS-1:0] follow_q;
  logic  [COUNT-1:0][NUM_SLOTS-1:0] return_q;
  fail_t [COUNT-1:0]                hop_fail_back;

  for (genvar i = 0; i < COUNT; i++) begin : g_collar
    localparam int unsigned ID = FIRST + i;
    localparam desc_t DESC = desc_of(COLLAR_W'(ID));
    localparam int unsigned HOP = int'(DESC.distance) - BRANCH;

    if (int'(DESC.distance) < BRANCH) begin : g_bad_distance
      $error("hmb_tbus_leaf: collar distance below its branch stages");
    end

    logic [NUM_SLOTS-1:0] first_hit;
    logic [NUM_SLOTS-1:0] pick;
    logic                 following;
    logic                 release_lane;
    logic                 echo_back;
    cmd_t                 forward;
    cmd_t                 forward_q;

    for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_lane
      assign hit[i][s] = branch_cmd[s].kind == CMD_SELECT &&
                         branch_cmd[s].addr[COLLAR_W-1:0] == COLLAR_W'(ID);
    end

    // lowest lane wins a double SELECT, which the checker flags
    assign first_hit = hit[i] & (~hit[i] + 1'b1);
    assign following = |follow_q[i];
    assign pick      = following ? follow_q[i] : first_hit;

    always_comb begin
      forward = '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (pick[s]) begin
          forward = forward | branch_cmd[s];
        end
      end
    end

    assign release_lane = following && forward.kind == CMD_END;
    assign echo_back    = hop_fail_back[i].last;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        follow_q[i] <= '0;
        return_q[i] <= '0;
        forward_q   <= '0;
      end else begin
        forward_q <= forward;

        if (release_lane) begin
          follow_q[i] <= '0;
        end else if (!following) begin
          follow_q[i] <= first_hit;
        end

        if (!following && |first_hit) begin
          return_q[i] <= first_hit;
        end else if (echo_back) begin
          return_q[i] <= '0;
        end
      end
    end

    hmb_tbus_delay #(
        .WIDTH(CMD_BITS),
        .DEPTH(HOP)
    ) u_hop_cmd (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_data (forward_q),
        .out_data(hop_cmd[i])
    );

    hmb_tbus_delay #(
        .WIDTH(FAIL_BITS),
        .DEPTH(HOP)
    ) u_hop_fail (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_data (hop_fail[i]),
        .out_data(hop_fail_back[i])
    );
  end

  // ===========================================================================
  // Fail merge per lane
  // ===========================================================================
  fail_t [NUM_SLOTS-1:0] merge;

  always_comb begin
    merge = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int i = 0; i < COUNT; i++) begin
        if (return_q[i][s]) begin
          merge[s] = merge[s] | hop_fail_back[i];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_q <= '0;
    end else begin
      merge_q <= merge;
    end
  end

endmodule
