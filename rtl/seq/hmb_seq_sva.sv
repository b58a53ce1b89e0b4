// =============================================================================
// hmb_seq_sva.sv : slot context issue checker
// =============================================================================

module hmb_seq_sva
  import hmb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   start,
    input logic      [DIST_W-1:0] start_distance,
    input logic      [       1:0] start_read_lat,
    input logic                   abort_req,
    input logic                   halt,
    input logic                   busy,
    input logic                   end_sent,
    input logic                   diag_stop,
    input logic                   diag_resume,
    input logic                   stopped,
    input logic                   hold_now,
    input logic      [       1:0] state_q,
    input logic                   cur_valid_q,
    input logic      [       1:0] queue_valid_q,
    input cmd_kind_e              item_kind,
    input logic      [  OP_W-1:0] item_op,
    input logic      [  OP_W-1:0] last_op
);

  default clocking cb @(posedge clk);
  endclocking

  // The checks wait for the first reset. An initial block gives the flag its
  // start value, because a random power-up 1 would enable them before it.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= reset_seen | ~rst_n;

  default disable iff (!rst_n || !reset_seen);

  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] RUN = 2'd1;
  localparam logic [1:0] HOLD = 2'd2;
  localparam int unsigned WAIT_W = 6;

  // ===========================================================================
  // Start and end
  // ===========================================================================
  a_start_idle :
  assert property (start |-> state_q == IDLE);

  a_start_select :
  assert property (start |-> item_kind == CMD_SELECT);

  a_start_busy :
  assert property (start |=> busy);

  a_stop_next :
  assert property (state_q != IDLE && (abort_req || halt) |-> item_kind == CMD_END);

  a_end_idle :
  assert property (item_kind == CMD_END |=> state_q == IDLE && end_sent);

  a_end_busy :
  assert property (end_sent |-> busy);

  // ===========================================================================
  // Issue without gaps
  // ===========================================================================
  a_no_gap :
  assert property (state_q == RUN |-> cur_valid_q || item_kind == CMD_END);

  a_queue_order :
  assert property (queue_valid_q[1] |-> queue_valid_q[0]);

  a_op_index :
  assert property (item_kind == CMD_OP |-> item_op <= last_op);

  // ===========================================================================
  // Diagnosis stop
  // ===========================================================================
  // The drain is counted here from the descriptor, apart from the design.
  logic [WAIT_W-1:0] drain_need_q;
  logic [WAIT_W-1:0] held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_need_q <= '0;
      held_q       <= '0;
    end else begin
      if (start) begin
        drain_need_q <= WAIT_W'({start_distance, 1'b0}) + WAIT_W'(start_read_lat) + WAIT_W'(10);
      end
      if (state_q != HOLD) begin
        held_q <= '0;
      end else if (held_q != '1) begin
        held_q <= held_q + 1'b1;
      end
    end
  end

  a_stop_freezes :
  assert property (state_q == RUN && diag_stop && !(abort_req || halt) |-> item_kind == CMD_IDLE);

  a_hold_no_op :
  assert property (state_q == HOLD |-> item_kind inside {CMD_IDLE, CMD_END});

  a_stopped_held :
  assert property (stopped |-> state_q == HOLD);

  a_stopped_drained :
  assert property (stopped |-> held_q >= drain_need_q);

  a_stopped_soon :
  assert property (state_q == HOLD && held_q == drain_need_q |-> stopped);

  a_stopped_stays :
  assert property (stopped && !diag_resume && !abort_req && !halt |=> stopped);

  a_resume_stopped :
  assert property (diag_resume |-> stopped);

  a_resume_runs :
  assert property (stopped && diag_resume && !abort_req && !halt |=> state_q == RUN);

  a_hold_entry :
  assert property (hold_now |=> state_q == HOLD);

endmodule

bind hmb_seq_ctx hmb_seq_sva u_seq_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (start),
    .start_distance(start_distance),
    .start_read_lat(start_read_lat),
    .abort_req     (abort_req),
    .halt          (halt),
    .busy          (busy),
    .end_sent      (end_sent),
    .diag_stop     (diag_stop),
    .diag_resume   (diag_resume),
    .stopped       (stopped),
    .hold_now      (hold_now),
    .state_q       (state_q),
    .cur_valid_q   (cur_valid_q),
    .queue_valid_q (queue_valid_q),
    .item_kind     (item_kind),
    .item_op       (item_op),
    .last_op       (cur_ops.last_op)
);
