// =============================================================================
// hmb_seq_sva.sv : slot context issue checker
// =============================================================================

module hmb_seq_sva
  import hmb_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 start,
    input logic                 abort_req,
    input logic                 halt,
    input logic                 busy,
    input logic                 end_sent,
    input logic      [     1:0] state_q,
    input logic                 cur_valid_q,
    input logic      [     1:0] queue_valid_q,
    input logic                 walk_skip,
    input logic                 walk_fire,
    input cmd_kind_e            item_kind,
    input logic      [OP_W-1:0] item_op,
    input logic      [OP_W-1:0] last_op
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] RUN = 2'd2;

  // ===========================================================================
  // Start and end
  // ===========================================================================
  a_start_idle :
  assert property (start |-> state_q == IDLE);

  a_start_busy :
  assert property (start |=> busy);

  a_select_after_start :
  assert property (start |=> item_kind == CMD_SELECT);

  a_stop_next :
  assert property (state_q == RUN && (abort_req || halt) |-> item_kind == CMD_END);

  a_end_idle :
  assert property (item_kind == CMD_END |=> state_q == IDLE && end_sent);

  a_end_busy :
  assert property (end_sent |-> busy);

  // ===========================================================================
  // Issue without gaps
  // ===========================================================================
  // A chain of looping zero-length pauses may cost the walker its lead, so a
  // gap is allowed only once the walker has stepped over one in this run.
  logic skipped_q;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      skipped_q <= 1'b0;
    end else if (walk_skip && walk_fire) begin
      skipped_q <= 1'b1;
    end
  end

  a_no_gap :
  assert property (state_q == RUN |-> cur_valid_q || skipped_q || item_kind == CMD_END);

  a_queue_order :
  assert property (queue_valid_q[1] |-> queue_valid_q[0]);

  a_op_index :
  assert property (item_kind == CMD_OP |-> item_op <= last_op);

endmodule

bind hmb_seq_ctx hmb_seq_sva u_seq_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .abort_req    (abort_req),
    .halt         (halt),
    .busy         (busy),
    .end_sent     (end_sent),
    .state_q      (state_q),
    .cur_valid_q  (cur_valid_q),
    .queue_valid_q(queue_valid_q),
    .walk_skip    (walk_skip),
    .walk_fire    (walk_fire),
    .item_kind    (item_kind),
    .item_op      (item_op),
    .last_op      (cur_ops.last_op)
);
