// =============================================================================
// hmb_seq_table.sv : element successor tables for the walkers
// =============================================================================

module hmb_seq_table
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

    // walker tables
    output launch_t                 launch,
    output step_t   [NUM_ELEMS-1:0] steps,
    output logic                    program_ok
);

  // The tables are rebuilt from the store in four registered stages. The
  // sequencer holds uc.ready low until they reflect a store write.

  // ===========================================================================
  // Element classes
  // ===========================================================================
  // A pause of length zero without a loop issues nothing and changes nothing,
  // so the walker never visits it. With a loop it only moves the counter.
  logic [NUM_ELEMS-1:0] transparent;
  logic [NUM_ELEMS-1:0] zero_loop;

  always_comb begin
    for (int e = 0; e < NUM_ELEMS; e++) begin
      transparent[e] = store_ctrl[e].pause && ops_zero[e] && !store_ctrl[e].loop_en;
      zero_loop[e]   = store_ctrl[e].pause && ops_zero[e] && store_ctrl[e].loop_en;
    end
  end

  // ===========================================================================
  // Stage 1: first element at or after each element
  // ===========================================================================
  elem_ref_t [NUM_ELEMS-1:0] scan;
  elem_ref_t [NUM_ELEMS-1:0] scan_q;
  logic      [NUM_ELEMS-1:0] member;
  logic      [NUM_ELEMS-1:0] member_q;

  // elements up to the first one with last
  always_comb begin
    logic before_last;
    before_last = 1'b1;
    for (int e = 0; e < NUM_ELEMS; e++) begin
      member[e]   = before_last;
      before_last = before_last && !store_ctrl[e].last;
    end
  end

  always_comb begin
    scan[NUM_ELEMS-1] = '{done: transparent[NUM_ELEMS-1], elem: ELEM_W'(NUM_ELEMS - 1)};
    for (int e = NUM_ELEMS - 2; e >= 0; e--) begin
      if (!transparent[e]) begin
        scan[e] = '{done: 1'b0, elem: ELEM_W'(e)};
      end else if (store_ctrl[e].last) begin
        scan[e] = '{done: 1'b1, elem: ELEM_W'(e)};
      end else begin
        scan[e] = scan[e+1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_q   <= '0;
      member_q <= '1;
    end else begin
      scan_q   <= scan;
      member_q <= member;
    end
  end

  // ===========================================================================
  // Stage 2: successor and clamped loop target
  // ===========================================================================
  // A loop target is clamped to its own element, so the target of element e
  // is one of positions 0 to e. The one-hot pick below spans only those.
  logic [NUM_ELEMS-1:0][NUM_ELEMS-1:0] loop_pick;

  always_comb begin
    loop_pick = '0;
    for (int e = 0; e < NUM_ELEMS; e++) begin
      for (int i = 0; i < e; i++) begin
        loop_pick[e][i] = (store_ctrl[e].loop_to == ELEM_W'(i));
      end
      loop_pick[e][e] = (store_ctrl[e].loop_to >= ELEM_W'(e));
    end
  end

  elem_ref_t [NUM_ELEMS-1:0] next_q;
  elem_ref_t [NUM_ELEMS-1:0] again_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_q  <= '0;
      again_q <= '0;
    end else begin
      for (int e = 0; e < NUM_ELEMS; e++) begin
        elem_ref_t again;
        if (store_ctrl[e].last || (e == NUM_ELEMS - 1)) begin
          next_q[e] <= '{done: 1'b1, elem: ELEM_W'(e)};
        end else begin
          next_q[e] <= scan_q[e+1];
        end
        again = '0;
        for (int i = 0; i <= e; i++) begin
          again = again | (scan_q[i] & {$bits(elem_ref_t) {loop_pick[e][i]}});
        end
        again_q[e] <= again;
      end
    end
  end

  // ===========================================================================
  // Stage 3: steps with a looping zero-length destination resolved
  // ===========================================================================
  // destination facts of a branch
  typedef struct packed {
    elem_ref_t         again;
    elem_ref_t         after;
    logic              zero_loop;
    logic [LOOP_W-1:0] count;
  } dest_t;

  // reach[p] holds the facts of the first element at or after p that is not
  // transparent, built by the same chain as the scan. A successor branch then
  // reads reach[e+1] instead of looking its destination up.
  dest_t [NUM_ELEMS-1:0] own;
  dest_t [NUM_ELEMS-1:0] reach;
  dest_t [NUM_ELEMS-1:0] next_dest;
  dest_t [NUM_ELEMS-1:0] again_dest;

  always_comb begin
    for (int e = 0; e < NUM_ELEMS; e++) begin
      own[e] = '{
          again: again_q[e],
          after: next_q[e],
          zero_loop: zero_loop[e],
          count: store_ctrl[e].loop_count
      };
    end

    reach[NUM_ELEMS-1] = own[NUM_ELEMS-1];
    for (int p = NUM_ELEMS - 2; p >= 0; p--) begin
      reach[p] = (transparent[p] && !store_ctrl[p].last) ? reach[p+1] : own[p];
    end

    for (int e = 0; e < NUM_ELEMS; e++) begin
      if (store_ctrl[e].last || (e == NUM_ELEMS - 1)) begin
        next_dest[e] = own[e];
      end else begin
        next_dest[e] = reach[e+1];
      end
      again_dest[e] = '0;
      for (int i = 0; i <= e; i++) begin
        again_dest[e] = again_dest[e] | (reach[i] & {$bits(dest_t) {loop_pick[e][i]}});
      end
    end
  end

  // A looping zero-length pause that loops to itself always leaves with a
  // cleared counter, whatever the counter was, so it is decided as fixed.
  // After a loop back the counter is one higher when the destination decides,
  // so its limit is one lower.
  function automatic branch_t resolve(input elem_ref_t dest, input dest_t facts, input logic fixed,
                                      input logic fixed_take, input logic loop_back);
    branch_t branch;
    logic    self_loop;
    self_loop         = (facts.again == dest);
    branch            = '0;
    branch.dest       = dest;
    branch.again      = facts.again;
    branch.after      = facts.after;
    branch.zero_loop  = !dest.done && facts.zero_loop;
    branch.fixed      = fixed || self_loop;
    branch.fixed_take = fixed_take && !self_loop;
    branch.limit      = facts.count - LOOP_W'(loop_back);
    return branch;
  endfunction

  // A looping zero-length pause that reaches another one directly would
  // need a second loop decision in the same walker step. Such a program is
  // forbidden, and the register file refuses to start it.
  logic [NUM_ELEMS-1:0] chained;
  logic [NUM_ELEMS-1:0] chained_q;

  always_comb begin
    for (int e = 0; e < NUM_ELEMS; e++) begin
      logic after_zero;
      logic again_zero;
      after_zero = !next_q[e].done && next_dest[e].zero_loop;
      again_zero = !again_q[e].done && again_dest[e].zero_loop && (again_q[e].elem != ELEM_W'(e));
      chained[e] = member_q[e] && zero_loop[e] && (after_zero || again_zero);
    end
  end

  elem_ref_t first_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steps     <= '0;
      first_q   <= '0;
      chained_q <= '0;
    end else begin
      chained_q <= chained;
      for (int e = 0; e < NUM_ELEMS; e++) begin
        steps[e].loop <= resolve(again_q[e], again_dest[e], again_dest[e].count == '0, 1'b0, 1'b1);

        // a looping element has just cleared the counter
        steps[e].next <= resolve(
            next_q[e], next_dest[e], store_ctrl[e].loop_en, next_dest[e].count != '0, 1'b0
        );
      end

      // the first element never loops to an earlier one, so a looping
      // zero-length first element only clears the counter
      if (!scan_q[0].done && reach[0].zero_loop) begin
        first_q <= reach[0].after;
      end else begin
        first_q <= scan_q[0];
      end
    end
  end

  // ===========================================================================
  // Stage 4: first record, the walker step behind it and the program check
  // ===========================================================================
  // This is the walker step of the first element with the counter at zero.
  uc_ctrl_t first_ctrl;
  step_t    first_step;
  logic     first_loops;
  branch_t  first_branch;
  logic     first_take;
  rec_t     first_rec;

  assign first_ctrl   = store_ctrl[first_q.elem];
  assign first_step   = steps[first_q.elem];
  assign first_loops  = first_ctrl.loop_en && (first_ctrl.loop_count != '0);
  assign first_branch = first_loops ? first_step.loop : first_step.next;
  assign first_take   = first_branch.fixed ? first_branch.fixed_take : (first_branch.limit != '0);

  // loop_to and last are already folded into the first step
  logic unused_first;
  assign unused_first = ^{first_ctrl.reserved2, first_ctrl.reserved1, first_ctrl.loop_to, first_ctrl.last};

  always_comb begin
    first_rec           = '0;
    first_rec.elem      = first_q.elem;
    first_rec.down      = first_ctrl.down;
    first_rec.col_fast  = first_ctrl.col_fast;
    first_rec.bg        = first_ctrl.bg;
    first_rec.pause_one = ops_one[first_q.elem];
    first_rec.ops       = store_ops[first_q.elem];
    if (first_q.done) begin
      first_rec.kind = REC_END;
    end else if (first_ctrl.pause) begin
      first_rec.kind = REC_PAUSE;
    end else begin
      first_rec.kind = REC_OPS;
    end
  end

  // The program check is complete one cycle ahead of the launch record, in
  // time for a command that the register file sends on uc.ready_next.
  assign program_ok = !(|chained_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch <= '0;
    end else begin
      launch.skip  <= !first_q.done && zero_loop[first_q.elem];
      launch.first <= first_rec;
      if (!first_q.done && zero_loop[first_q.elem]) begin
        launch.next      <= first_q;
        launch.next_loop <= '0;
      end else if (!first_branch.zero_loop) begin
        launch.next      <= first_branch.dest;
        launch.next_loop <= LOOP_W'(first_loops);
      end else if (first_take) begin
        launch.next      <= first_branch.again;
        launch.next_loop <= LOOP_W'(first_loops) + 1'b1;
      end else begin
        launch.next      <= first_branch.after;
        launch.next_loop <= '0;
      end
    end
  end

endmodule
