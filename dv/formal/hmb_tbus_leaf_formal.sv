// =============================================================================
// hmb_tbus_leaf_formal.sv : test bus leaf ownership and order harness
// =============================================================================

module hmb_tbus_leaf_formal
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter int unsigned LEAF  = 1,
    parameter int unsigned FIRST = 4,
    parameter int unsigned COUNT = 4
) (
    input logic clk,
    input logic rst_n,

    input cmd_t  [NUM_SLOTS-1:0] lane_cmd,
    input fail_t [    COUNT-1:0] hop_fail
);

  // ===========================================================================
  // Design
  // ===========================================================================
  cmd_t  [    COUNT-1:0] hop_cmd;
  fail_t [NUM_SLOTS-1:0] lane_fail;

  hmb_tbus_leaf #(
      .LEAF (LEAF),
      .FIRST(FIRST),
      .COUNT(COUNT)
  ) u_leaf (
      .clk      (clk),
      .rst_n    (rst_n),
      .lane_cmd (lane_cmd),
      .lane_fail(lane_fail),
      .hop_cmd  (hop_cmd),
      .hop_fail (hop_fail)
  );

  // The only initialized flop: it holds the proof's first step in reset.
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Reference owner per collar
  // ===========================================================================
  // The reference follows the lanes before the branch stages and carries the
  // owned lane's command through a delay of distance + 1, as specified.
  for (genvar i = 0; i < COUNT; i++) begin : g_collar
    localparam desc_t DESC = desc_of(COLLAR_W'(FIRST + i));
    localparam int unsigned D = int'(DESC.distance);
    localparam int unsigned BRANCH = branch_stages(LEAF);

    logic [NUM_SLOTS-1:0]                hit;
    logic [NUM_SLOTS-1:0]                first_hit;
    logic [NUM_SLOTS-1:0]                pick;
    logic [NUM_SLOTS-1:0]                follow_q;
    logic                                following;
    cmd_t                                forward;
    cmd_t [          D:0]                expect_q;
    logic [     BRANCH:0][NUM_SLOTS-1:0] follow_history;
    logic [NUM_SLOTS-1:0]                design_follow;

    for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_lane
      assign hit[s] = lane_cmd[s].kind == CMD_SELECT
          && lane_cmd[s].addr[COLLAR_W-1:0] == COLLAR_W'(FIRST + i);
    end

    assign first_hit = hit & (~hit + 1'b1);
    assign following = |follow_q;
    assign pick      = following ? follow_q : first_hit;

    always_comb begin
      forward = '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (pick[s]) begin
          forward = lane_cmd[s];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        follow_q <= '0;
        expect_q <= '0;
      end else begin
        if (following && forward.kind == CMD_END) begin
          follow_q <= '0;
        end else if (!following) begin
          follow_q <= first_hit;
        end

        expect_q[0] <= forward;
        for (int k = 1; k <= D; k++) begin
          expect_q[k] <= expect_q[k-1];
        end
      end
    end

    assign design_follow = u_leaf.follow_q[i];

    // owner as the design sees it, after the branch stages
    assign follow_history[0] = follow_q;

    for (genvar k = 1; k <= BRANCH; k++) begin : g_history
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          follow_history[k] <= '0;
        end else begin
          follow_history[k] <= follow_history[k-1];
        end
      end
    end

    // -------------------------------------------------------------------------
    // Properties
    // -------------------------------------------------------------------------
    always_comb begin
      if (rst_n) begin
        p_follow_one_lane : assert ((design_follow & (design_follow - 1'b1)) == '0);
        p_kind_in_order : assert (hop_cmd[i].kind == expect_q[D].kind);
        p_command_in_order : assert (hop_cmd[i].kind == CMD_IDLE || hop_cmd[i] == expect_q[D]);

        // induction strengthening
        p_owner_tracks : assert (design_follow == follow_history[BRANCH]);
      end
    end
  end

  logic unused_fail;

  assign unused_fail = ^lane_fail;

endmodule
