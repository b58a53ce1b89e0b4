// =============================================================================
// hmb_seq_ctx.sv : one slot's element walker and issue control
// =============================================================================

module hmb_seq_ctx
  import hmb_pkg::*;
  import hmb_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // microcode store
    input logic     [NUM_ELEMS-1:0][31:0] store_ops,
    input uc_ctrl_t [NUM_ELEMS-1:0]       store_ctrl,
    input logic     [NUM_ELEMS-1:0]       ops_zero,
    input logic     [NUM_ELEMS-1:0]       ops_one,
    input launch_t                        launch,
    input step_t    [NUM_ELEMS-1:0]       steps,

    // slot control
    input  logic              start,
    input  logic [DIST_W-1:0] start_distance,
    input  logic [       1:0] start_read_lat,
    input  logic              abort_req,
    input  logic              halt,
    input  logic              end_sent,
    output logic              busy,

    // diagnosis stop
    input  logic diag_stop,
    input  logic diag_resume,
    output logic stopped,

    // address generator control
    output logic addr_load,
    output logic load_down,
    output logic load_col_fast,
    output logic addr_step,
    input  logic addr_last,

    // item issued this cycle
    output cmd_kind_e              item_kind,
    output logic                   item_write,
    output logic                   item_data,
    output bg_e                    item_bg,
    output logic      [ELEM_W-1:0] item_elem,
    output logic      [  OP_W-1:0] item_op,
    output logic      [LOOP_W-1:0] item_loop
);

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_RUN  = 2'd1,
    ST_HOLD = 2'd2
  } state_e;

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned DRAIN_W = 5;

  // Cycles from a stop to the log holding every result: the round trip
  // bound of 2 * distance + read_lat + 8, two cycles of fail lookup and the
  // log write.
  localparam int unsigned DRAIN_EXTRA = 10;

  // ===========================================================================
  // Slot state
  // ===========================================================================
  // A diagnosis stop freezes the whole issue state in place (HOLD), so a
  // resume goes on with the first item not issued. Abort and halt still end
  // a held slot with END.
  state_e state_q;
  logic   stop_pending_q;
  logic   start_now;
  logic   end_now;
  logic   hold_now;
  logic   advance;
  logic   issue_end;

  assign start_now = start && (state_q == ST_IDLE);
  assign end_now   = (state_q != ST_IDLE) && (abort_req || halt || stop_pending_q);
  assign hold_now  = (state_q == ST_RUN) && diag_stop && !end_now;
  assign advance   = (state_q == ST_RUN) && !diag_stop && !end_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      stop_pending_q <= 1'b0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          stop_pending_q <= start && abort_req;
          if (start) begin
            state_q <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (issue_end) begin
            state_q        <= ST_IDLE;
            stop_pending_q <= 1'b0;
          end else if (hold_now) begin
            state_q <= ST_HOLD;
          end
        end
        ST_HOLD: begin
          if (issue_end) begin
            state_q        <= ST_IDLE;
            stop_pending_q <= 1'b0;
          end else if (diag_resume) begin
            state_q <= ST_RUN;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign busy = (state_q != ST_IDLE) || end_sent;

  // ===========================================================================
  // Drain after a stop
  // ===========================================================================
  logic [DRAIN_W-1:0] drain_init_q;
  logic [DRAIN_W-1:0] drain_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_init_q <= '0;
      drain_q      <= '0;
    end else begin
      if (start_now) begin
        drain_init_q <= DRAIN_W'({start_distance, 1'b0}) + DRAIN_W'(start_read_lat)
            + DRAIN_W'(DRAIN_EXTRA);
      end
      if (hold_now) begin
        drain_q <= drain_init_q;
      end else if (drain_q != '0) begin
        drain_q <= drain_q - 1'b1;
      end
    end
  end

  assign stopped = (state_q == ST_HOLD) && (drain_q == '0);

  // ===========================================================================
  // Element walker
  // ===========================================================================
  // The walker runs ahead of the issue stage through the element order and
  // the loop counter, filling a two-entry record queue. A looping pause of
  // length zero that the tables could not resolve takes a walker step
  // without a record.
  typedef enum logic [1:0] {
    WALK_IDLE = 2'd0,
    WALK_RUN  = 2'd1,
    WALK_END  = 2'd2
  } walk_e;

  walk_e                 walk_q;
  logic     [ELEM_W-1:0] walk_elem_q;
  logic     [ELEM_W-1:0] walk_copy_q;
  uc_ctrl_t              walk_rec_ctrl;
  logic     [LOOP_W-1:0] walk_loop_q;
  logic                  walk_loop_en;
  logic     [LOOP_W-1:0] walk_loop_count;
  logic     [      31:0] walk_ops;
  rec_t                  walk_rec;
  logic                  walk_rec_valid;
  logic                  walk_skip;
  logic                  walk_fire;
  logic                  loop_back;

  // The element index is held twice, so the step loop and the record muxes
  // each drive about half of the select load.
  assign walk_loop_en    = store_ctrl[walk_elem_q].loop_en;
  assign walk_loop_count = store_ctrl[walk_elem_q].loop_count;
  assign walk_rec_ctrl   = store_ctrl[walk_copy_q];
  assign walk_ops        = store_ops[walk_copy_q];

  always_comb begin
    walk_rec           = '0;
    walk_rec.elem      = walk_copy_q;
    walk_rec.loop      = walk_loop_q;
    walk_rec.down      = walk_rec_ctrl.down;
    walk_rec.col_fast  = walk_rec_ctrl.col_fast;
    walk_rec.bg        = walk_rec_ctrl.bg;
    walk_rec.pause_one = ops_one[walk_copy_q];
    walk_rec.ops       = walk_ops;
    if (walk_q == WALK_END) begin
      walk_rec.kind = REC_END;
    end else if (walk_rec_ctrl.pause) begin
      walk_rec.kind = REC_PAUSE;
    end else begin
      walk_rec.kind = REC_OPS;
    end
  end

  assign walk_skip      = (walk_q == WALK_RUN) && walk_rec_ctrl.pause && ops_zero[walk_copy_q];
  assign walk_rec_valid = (walk_q != WALK_IDLE) && !walk_skip;

  assign loop_back      = walk_loop_en && (walk_loop_q < walk_loop_count);

  // ===========================================================================
  // Record queue
  // ===========================================================================
  rec_t [QUEUE_DEPTH-1:0] queue_q;
  logic [QUEUE_DEPTH-1:0] queue_valid_q;
  rec_t                   head;
  logic                   head_valid;
  logic                   take;
  logic                   take_bypass;
  logic                   want_load;

  assign head        = queue_valid_q[0] ? queue_q[0] : walk_rec;
  assign head_valid  = queue_valid_q[0] || walk_rec_valid;
  assign take        = want_load && head_valid;
  assign take_bypass = take && !queue_valid_q[0];
  // The walker steps whenever the queue is not full. It need not wait for a
  // take, because one record left in the queue covers a one-cycle element.
  assign walk_fire   = (walk_q != WALK_IDLE) && !queue_valid_q[QUEUE_DEPTH-1];

  // next element and counter, with a looping zero-length destination decided
  // in the same step
  step_t                  walk_step;
  branch_t                branch;
  logic                   branch_take;
  elem_ref_t              step_dest;
  logic      [LOOP_W-1:0] step_loop;
  logic      [LOOP_W-1:0] count_in;

  assign walk_step = steps[walk_elem_q];

  always_comb begin
    if (loop_back) begin
      branch   = walk_step.loop;
      count_in = walk_loop_q + 1'b1;
    end else begin
      branch   = walk_step.next;
      count_in = walk_loop_en ? '0 : walk_loop_q;
    end
    branch_take = branch.fixed ? branch.fixed_take : (walk_loop_q < branch.limit);
    if (!branch.zero_loop) begin
      step_dest = branch.dest;
      step_loop = count_in;
    end else if (branch_take) begin
      step_dest = branch.again;
      step_loop = count_in + 1'b1;
    end else begin
      step_dest = branch.after;
      step_loop = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_q      <= WALK_IDLE;
      walk_elem_q <= '0;
      walk_copy_q <= '0;
      walk_loop_q <= '0;
    end else if (start_now) begin
      if (launch.first.kind == REC_END) begin
        walk_q <= WALK_IDLE;
      end else if (launch.next.done) begin
        walk_q <= WALK_END;
      end else begin
        walk_q <= WALK_RUN;
      end
      walk_elem_q <= launch.next.elem;
      walk_copy_q <= launch.next.elem;
      walk_loop_q <= launch.next_loop;
    end else if (issue_end) begin
      walk_q <= WALK_IDLE;
    end else if (walk_fire) begin
      if (walk_q == WALK_END) begin
        walk_q <= WALK_IDLE;
      end else if (step_dest.done) begin
        walk_q <= WALK_END;
      end else begin
        walk_elem_q <= step_dest.elem;
        walk_copy_q <= step_dest.elem;
        walk_loop_q <= step_loop;
      end
    end
  end

  // queue update, a record taken from the head leaves before the walker pushes
  logic [QUEUE_DEPTH-1:0] queue_valid_next;

  always_comb begin
    queue_valid_next = queue_valid_q;
    if (take && queue_valid_q[0]) begin
      queue_valid_next = {1'b0, queue_valid_q[QUEUE_DEPTH-1:1]};
    end
    if (walk_fire && walk_rec_valid && !take_bypass) begin
      if (!queue_valid_next[0]) begin
        queue_valid_next[0] = 1'b1;
      end else begin
        queue_valid_next[1] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
    end else if (start_now || issue_end) begin
      queue_valid_q <= '0;
    end else begin
      queue_valid_q <= queue_valid_next;
    end
  end

  // the walker pushes only into a queue that is not full
  always_ff @(posedge clk) begin
    if (take && queue_valid_q[0]) begin
      queue_q[0] <= queue_valid_q[1] ? queue_q[1] : walk_rec;
    end else if (walk_fire && walk_rec_valid && !take_bypass) begin
      if (queue_valid_q[0]) begin
        queue_q[1] <= walk_rec;
      end else begin
        queue_q[0] <= walk_rec;
      end
    end
  end

  // ===========================================================================
  // Current element
  // ===========================================================================
  rec_t               cur_q;
  logic               cur_valid_q;
  logic    [OP_W-1:0] op_q;
  logic    [    31:0] pause_left_q;
  logic               pause_last_q;
  logic               op_last;
  logic               elem_done;
  uc_ops_t            cur_ops;

  assign cur_ops = uc_ops_t'(cur_q.ops);

  // Order fields live in the address generator, and the successor tables
  // already account for last and loop_to.
  logic unused_cur;
  assign unused_cur = ^{
    cur_q.down,
    cur_q.col_fast,
    cur_q.pause_one,
    cur_ops.reserved0,
    walk_rec_ctrl.last,
    walk_rec_ctrl.loop_en,
    walk_rec_ctrl.loop_to,
    walk_rec_ctrl.loop_count,
    walk_rec_ctrl.reserved1,
    walk_rec_ctrl.reserved2
  };
  assign op_last = (op_q == cur_ops.last_op);

  always_comb begin
    elem_done = 1'b0;
    if (cur_valid_q) begin
      unique case (cur_q.kind)
        REC_OPS:   elem_done = op_last && addr_last;
        REC_PAUSE: elem_done = pause_last_q;
        default:   elem_done = 1'b0;
      endcase
    end
  end

  assign want_load = advance && (elem_done || !cur_valid_q);
  assign issue_end = end_now || (advance && cur_valid_q && (cur_q.kind == REC_END));

  // The first record comes from the tables, so the first operation issues
  // in the cycle after the start.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_q  <= 1'b0;
      cur_q        <= '0;
      op_q         <= '0;
      pause_left_q <= '0;
      pause_last_q <= 1'b0;
    end else if (start_now) begin
      cur_valid_q  <= !launch.skip;
      cur_q        <= launch.first;
      op_q         <= '0;
      pause_left_q <= launch.first.ops;
      pause_last_q <= launch.first.pause_one;
    end else if (issue_end) begin
      cur_valid_q <= 1'b0;
    end else if (want_load) begin
      cur_valid_q  <= head_valid;
      cur_q        <= head;
      op_q         <= '0;
      pause_left_q <= head.ops;
      pause_last_q <= head.pause_one;
    end else if (advance && cur_valid_q) begin
      if (cur_q.kind == REC_OPS) begin
        op_q <= op_last ? '0 : op_q + 1'b1;
      end else if (cur_q.kind == REC_PAUSE) begin
        pause_left_q <= pause_left_q - 1'b1;
        pause_last_q <= (pause_left_q == 32'd2);
      end
    end
  end

  // ===========================================================================
  // Generator control and issued item
  // ===========================================================================
  assign addr_load     = start_now || take;
  assign load_down     = start_now ? launch.first.down : head.down;
  assign load_col_fast = start_now ? launch.first.col_fast : head.col_fast;
  assign addr_step     = advance && cur_valid_q && (cur_q.kind == REC_OPS) && op_last && !addr_last;

  always_comb begin
    item_kind = CMD_IDLE;
    if (start_now) begin
      item_kind = CMD_SELECT;
    end else if (issue_end) begin
      item_kind = CMD_END;
    end else if (advance && cur_valid_q && (cur_q.kind == REC_OPS)) begin
      item_kind = CMD_OP;
    end
  end

  assign item_write = cur_ops.write[op_q];
  assign item_data  = cur_ops.data[op_q];
  assign item_bg    = cur_q.bg;
  assign item_elem  = cur_q.elem;
  assign item_op    = op_q;
  assign item_loop  = cur_q.loop;

endmodule
