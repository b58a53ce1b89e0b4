// =============================================================================
// hmb_tbus_sva.sv : test bus lane ownership and latency checker
// =============================================================================

module hmb_tbus_sva
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter int unsigned FIRST  = 0,
    parameter int unsigned COUNT  = 1,
    parameter int unsigned BRANCH = 0
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input cmd_t  [NUM_SLOTS-1:0]                lane_cmd,
    input cmd_t  [    COUNT-1:0]                hop_cmd,
    input fail_t [    COUNT-1:0]                hop_fail,
    input logic  [    COUNT-1:0]                hop_word,
    input logic  [    COUNT-1:0][NUM_SLOTS-1:0] hit,
    input logic  [    COUNT-1:0][NUM_SLOTS-1:0] follow_q,
    input logic  [    COUNT-1:0][NUM_SLOTS-1:0] return_q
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
  // Lane history
  // ===========================================================================
  cmd_t [MAX_DIST:0][NUM_SLOTS-1:0] history_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_q <= '0;
    end else begin
      history_q[0] <= lane_cmd;
      for (int k = 1; k <= MAX_DIST; k++) begin
        history_q[k] <= history_q[k-1];
      end
    end
  end

  // ===========================================================================
  // Per-collar checks
  // ===========================================================================
  for (genvar i = 0; i < COUNT; i++) begin : g_collar
    localparam desc_t DESC = desc_of(COLLAR_W'(FIRST + i));
    localparam int unsigned D = int'(DESC.distance);
    localparam int unsigned WIDTH = int'(DESC.width);

    logic [NUM_SLOTS-1:0] from_lane;
    logic                 returning;

    // lane_cmd is the slot lane, and a command reaches the collar d + 1 cycles later
    for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_lane
      assign from_lane[s] = history_q[D][s] == hop_cmd[i];
    end

    assign returning = |return_q[i];

    // a collar follows at most one lane
    a_one_select :
    assert property ($onehot0(hit[i]));

    a_select_free :
    assert property (|hit[i] |-> !returning);

    a_follow_onehot :
    assert property ($onehot0(follow_q[i]) && $onehot0(return_q[i]));

    a_op_latency :
    assert property (hop_cmd[i].kind != CMD_IDLE |-> |from_lane);

    // a followed lane reaches the collar whole, after the leaf register and the last hop
    for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_from
      a_op_from_owner :
      assert property (follow_q[i][s] |-> ##(D-BRANCH+1) hop_cmd[i] == history_q[D][s]);
    end

    // a word back from the hop stages
    a_fail_selected :
    assert property (hop_word[i] |-> returning);

    // the return stages keep neither the collar ID nor the bits above the width
    a_fail_in_width :
    assert property (hop_fail[i].valid || hop_fail[i].last |->
        hop_fail[i].collar == COLLAR_W'(FIRST + i) && ({1'b0, hop_fail[i].bits} >> WIDTH) == '0);
  end

  // exactly one collar answers on a lane at a time
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_lane_owner
    logic [COUNT-1:0] owner;

    for (genvar i = 0; i < COUNT; i++) begin : g_owner
      assign owner[i] = return_q[i][s];
    end

    a_lane_owner :
    assert property ($onehot0(owner));
  end

endmodule

bind hmb_tbus_leaf hmb_tbus_sva #(
    .FIRST (FIRST),
    .COUNT (COUNT),
    .BRANCH(BRANCH)
) u_tbus_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .lane_cmd(lane_cmd),
    .hop_cmd (hop_cmd),
    .hop_fail(hop_fail),
    .hop_word(hop_word),
    .hit     (hit),
    .follow_q(follow_q),
    .return_q(return_q)
);
