// =============================================================================
// hmb_tbus_leaf.sv : lane select and fail merge for one leaf
// =============================================================================

module hmb_tbus_leaf
  import hmb_pkg::*;
  import hmb_build_pkg::*;
  import hmb_tbus_pkg::*;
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

  // The control bits lead both words: kind in a command, valid and last in a
  // fail word. Only they are reset in the stages below.
  localparam int unsigned BRANCH = branch_stages(LEAF);
  localparam int unsigned CTRL_W = 2;
  localparam int unsigned CMD_DATA_W = CMD_BITS - CTRL_W;
  localparam int unsigned LEAF_W = widest_collar(FIRST, COUNT);

  // fail word of the merge and branch stages
  typedef struct packed {
    logic                valid;
    logic                last;
    logic [COLLAR_W-1:0] collar;
    logic [TAG_W-1:0]    tag;
    logic [LEAF_W-1:0]   bits;
  } leaf_fail_t;

  localparam int unsigned MERGE_BITS = $bits(leaf_fail_t);
  localparam int unsigned MERGE_DATA_W = MERGE_BITS - CTRL_W;

  // ===========================================================================
  // Shared branch, all lanes
  // ===========================================================================
  cmd_t       [NUM_SLOTS-1:0]                   branch_cmd;
  logic       [NUM_SLOTS-1:0][      CTRL_W-1:0] lane_cmd_ctrl;
  logic       [NUM_SLOTS-1:0][  CMD_DATA_W-1:0] lane_cmd_data;
  logic       [NUM_SLOTS-1:0][      CTRL_W-1:0] branch_cmd_ctrl;
  logic       [NUM_SLOTS-1:0][  CMD_DATA_W-1:0] branch_cmd_data;
  logic       [NUM_SLOTS-1:0][      CTRL_W-1:0] merge_ctrl_q;
  logic       [NUM_SLOTS-1:0][MERGE_DATA_W-1:0] merge_data_q;
  logic       [NUM_SLOTS-1:0][      CTRL_W-1:0] branch_fail_ctrl;
  logic       [NUM_SLOTS-1:0][MERGE_DATA_W-1:0] branch_fail_data;
  leaf_fail_t [NUM_SLOTS-1:0]                   branch_fail;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_split
    assign {lane_cmd_ctrl[s], lane_cmd_data[s]} = lane_cmd[s];
    assign branch_cmd[s] = {branch_cmd_ctrl[s], branch_cmd_data[s]};
    assign branch_fail[s] = {branch_fail_ctrl[s], branch_fail_data[s]};
    assign lane_fail[s] = {
      branch_fail_ctrl[s], branch_fail[s].collar, branch_fail[s].tag, DATA_W'(branch_fail[s].bits)
    };
  end

  hmb_tbus_delay #(
      .CTRL_W(NUM_SLOTS * CTRL_W),
      .DATA_W(NUM_SLOTS * CMD_DATA_W),
      .DEPTH (BRANCH)
  ) u_branch_cmd (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_ctrl (lane_cmd_ctrl),
      .in_data (lane_cmd_data),
      .out_ctrl(branch_cmd_ctrl),
      .out_data(branch_cmd_data)
  );

  hmb_tbus_delay #(
      .CTRL_W(NUM_SLOTS * CTRL_W),
      .DATA_W(NUM_SLOTS * MERGE_DATA_W),
      .DEPTH (BRANCH)
  ) u_branch_fail (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_ctrl (merge_ctrl_q),
      .in_data (merge_data_q),
      .out_ctrl(branch_fail_ctrl),
      .out_data(branch_fail_data)
  );

  // ===========================================================================
  // Per-collar lane select and last hop
  // ===========================================================================
  logic       [COUNT-1:0][NUM_SLOTS-1:0] hit;
  logic       [COUNT-1:0][NUM_SLOTS-1:0] follow_q;
  logic       [COUNT-1:0][NUM_SLOTS-1:0] return_q;
  leaf_fail_t [COUNT-1:0]                hop_fail_back;

  for (genvar i = 0; i < COUNT; i++) begin : g_collar
    localparam int unsigned ID = FIRST + i;
    localparam desc_t DESC = desc_of(COLLAR_W'(ID));
    localparam int unsigned HOP = int'(DESC.distance) - BRANCH;
    localparam int unsigned WIDTH = int'(DESC.width);

    // return stage word, sized to the memory
    typedef struct packed {
      logic [TAG_W-1:0] tag;
      logic [WIDTH-1:0] bits;
    } hop_data_t;

    if (int'(DESC.distance) < BRANCH) begin : g_bad_distance
      $error("hmb_tbus_leaf: collar distance below its branch stages");
    end

    logic      [ NUM_SLOTS-1:0] first_hit;
    logic      [ NUM_SLOTS-1:0] pick;
    logic                       following;
    logic                       release_lane;
    logic                       echo_back;
    cmd_t                       forward;
    logic      [    CTRL_W-1:0] forward_ctrl_q;
    logic      [CMD_DATA_W-1:0] forward_data_q;
    logic      [    CTRL_W-1:0] hop_cmd_ctrl;
    logic      [CMD_DATA_W-1:0] hop_cmd_data;
    logic      [    CTRL_W-1:0] hop_fail_ctrl;
    hop_data_t                  hop_fail_data;
    logic      [    CTRL_W-1:0] back_ctrl;
    hop_data_t                  back_data;
    logic                       unused_fail;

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
      forward_data_q <= forward[CMD_DATA_W-1:0];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        follow_q[i]    <= '0;
        return_q[i]    <= '0;
        forward_ctrl_q <= '0;
      end else begin
        forward_ctrl_q <= forward[CMD_BITS-1-:CTRL_W];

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
        .CTRL_W(CTRL_W),
        .DATA_W(CMD_DATA_W),
        .DEPTH (HOP)
    ) u_hop_cmd (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_ctrl (forward_ctrl_q),
        .in_data (forward_data_q),
        .out_ctrl(hop_cmd_ctrl),
        .out_data(hop_cmd_data)
    );

    assign hop_cmd[i]         = {hop_cmd_ctrl, hop_cmd_data};

    // The return stages drop the collar ID and the bits above the memory's
    // width. The collar drives those bits to zero, and the ID is put back
    // from the collar's position where the word enters the merge.
    assign hop_fail_ctrl      = {hop_fail[i].valid, hop_fail[i].last};
    assign hop_fail_data.tag  = hop_fail[i].tag;
    assign hop_fail_data.bits = hop_fail[i].bits[WIDTH-1:0];
    assign unused_fail        = ^{hop_fail[i].collar, hop_fail[i].bits};

    hmb_tbus_delay #(
        .CTRL_W(CTRL_W),
        .DATA_W($bits(hop_data_t)),
        .DEPTH (HOP)
    ) u_hop_fail (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_ctrl (hop_fail_ctrl),
        .in_data (hop_fail_data),
        .out_ctrl(back_ctrl),
        .out_data(back_data)
    );

    assign hop_fail_back[i] = {back_ctrl, COLLAR_W'(ID), back_data.tag, LEAF_W'(back_data.bits)};
  end

  // ===========================================================================
  // Fail merge per lane
  // ===========================================================================
  // A hop's word counts only with valid or last set, because the data bits
  // of the hop stages are not reset and its collar field is a constant.
  leaf_fail_t [NUM_SLOTS-1:0] merge;
  logic       [    COUNT-1:0] hop_word;

  always_comb begin
    for (int i = 0; i < COUNT; i++) begin
      hop_word[i] = hop_fail_back[i].valid || hop_fail_back[i].last;
    end
  end

  always_comb begin
    merge = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int i = 0; i < COUNT; i++) begin
        if (return_q[i][s] && hop_word[i]) begin
          merge[s] = merge[s] | hop_fail_back[i];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_ctrl_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        merge_ctrl_q[s] <= merge[s][MERGE_BITS-1-:CTRL_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      merge_data_q[s] <= merge[s][MERGE_DATA_W-1:0];
    end
  end

endmodule
