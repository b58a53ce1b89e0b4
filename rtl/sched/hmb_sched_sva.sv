// =============================================================================
// hmb_sched_sva.sv : scheduler slot and budget checks
// =============================================================================

module hmb_sched_sva
  import hmb_pkg::*;
#(
    parameter int unsigned NUM_SLOTS   = 8,
    parameter int unsigned NUM_COLLARS = 16,
    parameter int unsigned MEM_IDX_W   = 4,
    parameter int unsigned SLOT_IDX_W  = 3,
    parameter int unsigned OUTSTAND_W  = 9,
    parameter int unsigned QUEUE_W     = $clog2((NUM_SLOTS > 4) ? NUM_SLOTS : 4),
    parameter int unsigned BATCH_CNT_W = 4
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          head_pop,
    input logic       [  MEM_IDX_W-1:0]                  head_index,
    input logic       [   COLLAR_W-1:0]                  head_mem_id,
    input logic       [ SLOT_IDX_W-1:0]                  free_slot,
    input logic       [  NUM_SLOTS-1:0]                  slot_busy,
    input logic       [  NUM_SLOTS-1:0]                  slot_start,
    input logic       [  NUM_SLOTS-1:0]                  slot_released,
    input logic       [   BUDGET_W-1:0]                  weight_used,
    input logic       [   BUDGET_W-1:0]                  budget,
    input logic                                          running,
    input logic                                          report_valid,
    input logic       [  MEM_IDX_W-1:0]                  report_index,
    input logic                                          repair_report,
    input logic                                          report_drop,
    input logic       [ OUTSTAND_W-1:0]                  outstanding,
    input logic                                          done,
    input logic                                          busy,
    input logic                                          rrf_req,
    input logic                                          rrf_gnt,
    input logic                                          rrf_we,
    input logic       [   COLLAR_W-1:0]                  rrf_addr,
    input logic                                          rrf_access,
    input logic                                          prep_req,
    input logic                                          skip_valid,
    input logic       [NUM_COLLARS-1:0]                  enable,
    input logic                                          ready_idle,
    input logic                                          first_round,
    input logic                                          pick_load,
    input logic                                          pick_take,
    input logic       [   COLLAR_W-1:0]                  pick_mem,
    input logic       [      QUEUE_W:0]                  queue_count,
    input logic       [    QUEUE_W-1:0]                  queue_read,
    input logic                                          batch_take,
    input logic                                          batch_wait,
    input logic                                          batch_ready,
    input logic                                          batch_done,
    input logic       [  NUM_SLOTS-1:0]                  batch_valid,
    input logic       [  NUM_SLOTS-1:0][   COLLAR_W-1:0] batch_mem,
    input logic       [  NUM_SLOTS-1:0][SPARE_CNT_W-1:0] batch_rows,
    input logic       [  NUM_SLOTS-1:0][SPARE_CNT_W-1:0] batch_cols,
    input spare_use_t [NUM_COLLARS-1:0]                  spare_use,
    input logic                                          discard,
    input logic                                          return_push,
    input logic       [   COLLAR_W-1:0]                  return_mem,
    input logic       [SPARE_CNT_W-1:0]                  return_rows,
    input logic       [SPARE_CNT_W-1:0]                  return_cols,
    input logic                                          drop_now,
    input logic       [BATCH_CNT_W-1:0]                  batch_count,
    input logic       [   BUDGET_W-1:0]                  batch_weight,
    input logic                                          diag_run,
    input logic                                          halt_enable,
    input logic                                          stopped,
    input logic                                          fuse_prog,
    input logic                                          diag_arm,
    input logic                                          diag_resume,
    input logic                                          sense_start,
    input logic                                          prog_start,
    input logic                                          fuse_abort,
    input logic                                          repair_run,
    input logic                                          run_clear,
    input logic                                          walk_start,
    input logic                                          walk_drain,
    input logic       [NUM_COLLARS-1:0]                  walk_drop,
    input logic                                          ra2_abort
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
  // Slot grant
  // ===========================================================================
  // Only the batch of the acceptance cycle starts more than one slot.
  a_start_onehot :
  assert property (!$past(batch_take) |-> $onehot0(slot_start));

  a_start_free_slot :
  assert property (head_pop |-> !slot_busy[free_slot]);

  a_start_lowest_free :
  assert property (head_pop |-> ((~slot_busy) & ((NUM_SLOTS'(1) << free_slot) - 1'b1)) == '0);

  a_start_only_running :
  assert property (head_pop |-> running);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    a_no_restart :
    assert property (slot_start[s] |-> $past(!slot_busy[s]));

    a_release_busy :
    assert property (slot_released[s] |-> slot_busy[s]);
  end

  // ===========================================================================
  // Budget and reports
  // ===========================================================================
  a_weight_in_budget :
  assert property (running |-> weight_used <= budget);

  a_idle_no_weight :
  assert property (!busy |-> weight_used == '0 && slot_busy == '0);

  a_report_expected :
  assert property (report_valid |-> outstanding != '0 || head_pop || batch_take);

  a_done_pulse :
  assert property (done |=> !done);

  a_done_ends_busy :
  assert property (done |-> !busy);

  // ===========================================================================
  // Repair register file requests
  // ===========================================================================
  a_rrf_hold :
  assert property (rrf_req && !rrf_gnt |=> rrf_req && $stable(rrf_we) && $stable(rrf_addr));

  // no new read while a register access to the RRF waits for the port
  a_access_first :
  assert property (rrf_access && prep_req |-> $past(prep_req && !rrf_gnt));

  // ===========================================================================
  // Preparation
  // ===========================================================================
  logic                picked_q;
  logic [COLLAR_W-1:0] last_pick_q;

  always_ff @(posedge clk) begin
    if (!rst_n || pick_load) begin
      picked_q <= 1'b0;
    end else if (pick_take) begin
      picked_q    <= 1'b1;
      last_pick_q <= pick_mem;
    end
  end

  a_pick_ascending :
  assert property (pick_take && picked_q && !pick_load |-> pick_mem > last_pick_q);

  a_queue_bound :
  assert property (queue_count <= (QUEUE_W + 1)'(1 << QUEUE_W));

  // An ENABLE change while idle reloads the pick within a cycle, so the
  // first round never starts a memory that is not enabled.
  a_enable_reload :
  assert property (ready_idle && $changed(enable) && !pick_load |=> pick_load || !ready_idle);

  a_start_enabled :
  assert property (head_pop && first_round |-> enable[head_index]);

  a_skip_running :
  assert property (skip_valid |-> running);

  // ===========================================================================
  // First batch
  // ===========================================================================
  a_batch_all_free :
  assert property (batch_take |-> slot_busy == '0 && weight_used == '0 && !head_pop);

  a_batch_queue_front :
  assert property (batch_take |-> queue_read == '0);

  // A run that waits for its batch starts nothing else, and the pick ends
  // within its five stages.
  a_batch_wait_no_start :
  assert property (batch_wait |-> !head_pop && slot_busy == '0);

  // A command taken in a restart cycle waits through all five stages, and
  // the registered wait flag falls one cycle after the pick.
  a_batch_wait_bound :
  assert property (batch_wait |-> ##[0:5] !batch_wait);

  a_batch_contiguous :
  assert property ((batch_valid & (batch_valid + 1'b1)) == '0);

  a_batch_count :
  assert property ($countones(batch_valid) == int'(batch_count));

  a_batch_budget :
  assert property (batch_take |-> batch_weight <= budget);

  a_batch_first_round :
  assert property (batch_take |-> first_round && !diag_run);

  for (genvar k = 0; k < NUM_SLOTS; k++) begin : g_batch
    a_batch_enabled :
    assert property (batch_take && batch_valid[k] |-> enable[batch_mem[k][MEM_IDX_W-1:0]]);

    if (k > 0) begin : g_order
      a_batch_ascending :
      assert property (batch_take && batch_valid[k] |-> batch_mem[k] > batch_mem[k-1]);
    end
  end

  // ===========================================================================
  // Batch against the queue stream and the spare use table
  // ===========================================================================
  // The queue stream after a restart brings the batch memories first, with
  // the spare counts of their RRF words. Each must equal its batch entry, and
  // exactly those are dropped once the batch has started.
  localparam int unsigned STREAM_W = BATCH_CNT_W + 1;

  logic [   STREAM_W-1:0]                  stream_index;
  logic                                    taken_q;
  logic [  NUM_SLOTS-1:0]                  taken_valid;
  logic [  NUM_SLOTS-1:0][   COLLAR_W-1:0] taken_mem;
  logic [  NUM_SLOTS-1:0][SPARE_CNT_W-1:0] taken_rows;
  logic [  NUM_SLOTS-1:0][SPARE_CNT_W-1:0] taken_cols;
  logic [BATCH_CNT_W-1:0]                  taken_count;
  logic [   BUDGET_W-1:0]                  taken_weight;
  logic                                    stream_in_batch;
  logic                                    stream_checked;
  logic [   COLLAR_W-1:0]                  expect_mem;
  logic [SPARE_CNT_W-1:0]                  expect_rows;
  logic [SPARE_CNT_W-1:0]                  expect_cols;
  logic [BATCH_CNT_W-1:0]                  count_now;

  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      stream_index <= '0;
      taken_q      <= 1'b0;
    end else begin
      if (return_push && (stream_index < STREAM_W'(NUM_SLOTS))) begin
        stream_index <= stream_index + 1'b1;
      end
      if (batch_take) begin
        taken_q      <= 1'b1;
        taken_valid  <= batch_valid;
        taken_mem    <= batch_mem;
        taken_rows   <= batch_rows;
        taken_cols   <= batch_cols;
        taken_count  <= batch_count;
        taken_weight <= batch_weight;
      end
    end
  end

  always_comb begin
    stream_in_batch = 1'b0;
    expect_mem      = '0;
    expect_rows     = '0;
    expect_cols     = '0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (stream_index == STREAM_W'(k)) begin
        stream_in_batch = taken_q ? taken_valid[k] : (batch_ready && batch_valid[k]);
        expect_mem      = taken_q ? taken_mem[k] : batch_mem[k];
        expect_rows     = taken_q ? taken_rows[k] : batch_rows[k];
        expect_cols     = taken_q ? taken_cols[k] : batch_cols[k];
      end
    end
  end

  assign stream_checked = return_push && stream_in_batch;
  assign count_now      = taken_q ? taken_count : batch_count;

  a_batch_stream_match :
  assert property (stream_checked |->
      return_mem == expect_mem && return_rows == expect_rows && return_cols == expect_cols);

  a_batch_drop_exact :
  assert property (return_push && (taken_q || batch_take) |->
      drop_now == (stream_index < STREAM_W'(count_now)));

  a_batch_drop_after_take :
  assert property (drop_now |-> taken_q || batch_take);

  // Only the budget closes a batch that has a slot left, so the stream entry
  // behind the batch must not fit beside it. Memories over BUDGET never
  // reach the stream.
  logic                   closed_known;
  logic [BATCH_CNT_W-1:0] closed_count;
  logic [   WEIGHT_W-1:0] return_weight;
  logic [     BUDGET_W:0] closed_sum;

  assign closed_known = taken_q || batch_done;
  assign closed_count = taken_q ? taken_count : batch_count;
  assign return_weight = hmb_build_pkg::desc_of(return_mem).weight;
  assign closed_sum    = (BUDGET_W + 1)'(taken_q ? taken_weight : batch_weight)
      + (BUDGET_W + 1)'(return_weight);

  a_batch_closed_by_budget :
  assert property (return_push && closed_known && (stream_index == STREAM_W'(closed_count))
      && (closed_count < BATCH_CNT_W'(NUM_SLOTS)) |-> closed_sum > (BUDGET_W + 1)'(budget));

  for (genvar k = 0; k < NUM_SLOTS; k++) begin : g_batch_use
    spare_use_t                   use_k;
    logic       [SPARE_CNT_W-1:0] rows_k;
    logic       [SPARE_CNT_W-1:0] cols_k;

    assign use_k  = spare_use[batch_mem[k][MEM_IDX_W-1:0]];
    assign rows_k = hmb_build_pkg::desc_of(batch_mem[k]).spare_rows;
    assign cols_k = hmb_build_pkg::desc_of(batch_mem[k]).spare_cols;

    a_batch_spares_table :
    assert property (batch_ready && batch_valid[k] |->
        batch_rows[k] == ((rows_k > use_k.rows) ? rows_k - use_k.rows : '0)
        && batch_cols[k] == ((cols_k > use_k.cols) ? cols_k - use_k.cols : '0));
  end

  // Starts of a round are in strictly ascending memory order, batch included.
  logic                started_q;
  logic [COLLAR_W-1:0] last_start_q;
  logic [COLLAR_W-1:0] batch_last;

  always_comb begin
    batch_last = '0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (batch_valid[k]) begin
        batch_last = batch_mem[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || pick_load) begin
      started_q <= 1'b0;
    end else if (batch_take) begin
      started_q    <= 1'b1;
      last_start_q <= batch_last;
    end else if (head_pop) begin
      started_q    <= 1'b1;
      last_start_q <= head_mem_id;
    end
  end

  a_start_ascending :
  assert property (head_pop && started_q && !pick_load |-> head_mem_id > last_start_q);

  // ===========================================================================
  // Fresh spares dropped at the end of a REPAIR
  // ===========================================================================
  logic [NUM_COLLARS-1:0] repaired_seen;
  logic [NUM_COLLARS-1:0] repaired_dropped;

  always_ff @(posedge clk) begin
    if (!rst_n || run_clear) begin
      repaired_seen    <= '0;
      repaired_dropped <= '0;
    end else if (repair_report && repair_run) begin
      repaired_seen[report_index] <= 1'b1;
      if (report_drop) begin
        repaired_dropped[report_index] <= 1'b1;
      end
    end
  end

  // only memories that this command repaired lose spares
  a_walk_drop_repaired :
  assert property (walk_start |-> (walk_drop & ~repaired_seen) == '0);

  // a repair whose report the abort dropped is still taken out
  a_walk_drop_aborted :
  assert property (walk_start && walk_drain |-> (repaired_dropped & ~walk_drop) == '0);

  // RA2 has seen the abort by the time any report is dropped
  a_drop_abort_seen :
  assert property (report_valid && report_drop |-> ra2_abort);

  // ===========================================================================
  // Diagnosis and fuse commands
  // ===========================================================================
  a_diag_one_slot :
  assert property (diag_run && head_pop |-> free_slot == '0 && slot_busy == '0);

  a_diag_no_halt :
  assert property (diag_run |-> !halt_enable);

  a_stopped_diag :
  assert property (stopped |-> diag_run);

  a_resume_stopped :
  assert property (diag_resume |-> $past(stopped));

  a_fuse_abort_prog :
  assert property (fuse_abort |-> fuse_prog);

  logic [4:0] pulses;

  assign pulses = {diag_arm, diag_resume, sense_start, prog_start, fuse_abort};

  for (genvar p = 0; p < 5; p++) begin : g_pulse
    a_one_cycle :
    assert property (pulses[p] |=> !pulses[p]);
  end

endmodule

bind hmb_sched hmb_sched_sva #(
    .NUM_SLOTS  (hmb_build_pkg::NUM_SLOTS),
    .NUM_COLLARS(hmb_build_pkg::NUM_COLLARS),
    .MEM_IDX_W  (MEM_IDX_W),
    .SLOT_IDX_W ((hmb_build_pkg::NUM_SLOTS > 1) ? $clog2(hmb_build_pkg::NUM_SLOTS) : 1),
    .OUTSTAND_W (OUTSTAND_W),
    .BATCH_CNT_W(BATCH_CNT_W)
) u_sched_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .head_pop     (head_pop),
    .head_index   (head_mem[MEM_IDX_W-1:0]),
    .head_mem_id  (head_mem),
    .free_slot    (u_slots.free_slot),
    .slot_busy    (u_slots.slot_busy),
    .slot_start   (u_slots.start),
    .slot_released(u_slots.released),
    .weight_used  (u_slots.weight_used),
    .budget       (run.budget),
    .running      ((state == RUN) || clear_all),
    .report_valid (report.valid),
    .report_index (report_index),
    .repair_report(report.valid && report_repaired),
    .report_drop  (report_dropped),
    .outstanding  (outstanding),
    .done         (done),
    .busy         (active || power_on),
    .rrf_req      (rrf.req),
    .rrf_gnt      (rrf.gnt),
    .rrf_we       (rrf.we),
    .rrf_addr     (rrf.addr),
    .rrf_access   (run.rrf_access),
    .prep_req     (prep_req),
    .skip_valid   (skip_valid),
    .enable       (run.enable[hmb_build_pkg::NUM_COLLARS-1:0]),
    .ready_idle   (ready_idle),
    .first_round  (clear_all || ((state == RUN) && (round == ROUND_W'(1)))),
    .pick_load    (u_prep.load),
    .pick_take    (u_prep.pick_take),
    .pick_mem     (u_prep.pick_mem),
    .queue_count  (u_prep.queue_count),
    .queue_read   (u_prep.queue_read),
    .batch_take   (batch_take),
    .batch_wait   (batch_wait),
    .batch_ready  (batch_ready),
    .batch_done   (u_prep.u_batch.stage_valid[u_prep.u_batch.STAGES-1]),
    .batch_valid  (batch_valid),
    .batch_mem    (batch_mem),
    .batch_rows   (batch_rows),
    .batch_cols   (batch_cols),
    .spare_use    (spare_use),
    .discard      (u_prep.discard),
    .return_push  (u_prep.return_push),
    .return_mem   (u_prep.ready_entry.mem),
    .return_rows  (u_prep.ready_entry.rows),
    .return_cols  (u_prep.ready_entry.cols),
    .drop_now     (u_prep.drop_now),
    .batch_count  (batch_count),
    .batch_weight (batch_weight),
    .diag_run     (diag_cmd && active),
    .halt_enable  (slot.abort_stop_en),
    .stopped      (stopped),
    .fuse_prog    (state == FUSE_PROG),
    .diag_arm     (diag.arm),
    .diag_resume  (diag.resume),
    .sense_start  (fuse.sense_start),
    .prog_start   (fuse.prog_start),
    .fuse_abort   (fuse.abort),
    .repair_run   (repair_cmd),
    .run_clear    (clear_all),
    .walk_start   (walk_load),
    .walk_drain   (state == DRAIN),
    .walk_drop    (walk_drop),
    .ra2_abort    (report.abort)
);
