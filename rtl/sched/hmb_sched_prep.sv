// =============================================================================
// hmb_sched_prep.sv : next-memory pick, spare count read and queue
// =============================================================================

module hmb_sched_prep
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter int unsigned BATCH_CNT_W = $clog2(NUM_SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // round control
    input  logic                   load,
    input  logic [NUM_COLLARS-1:0] load_mask,
    input  logic                   flush,
    input  logic [   BUDGET_W-1:0] budget,
    input  logic                   skip_en,
    input  logic                   read_en,
    output logic                   changed,
    output logic                   idle,

    // spare use of every memory
    input spare_use_t [NUM_COLLARS-1:0] spare_use,

    // repair register file reads
    output logic                     rrf_req,
    output logic      [COLLAR_W-1:0] rrf_addr,
    input  logic                     rrf_gnt,
    input  logic                     rrf_rvalid,
    input  rrf_word_t                rrf_rdata,

    // memory over budget
    output logic                skip_valid,
    output logic [COLLAR_W-1:0] skip_mem,

    // queue head
    output logic                    head_valid,
    output logic  [   COLLAR_W-1:0] head_mem,
    output desc_t                   head_desc,
    output logic  [SPARE_CNT_W-1:0] head_rows,
    output logic  [SPARE_CNT_W-1:0] head_cols,
    input  logic                    head_pop,

    // first batch, prepared while idle
    input  logic                                     batch_en,
    input  logic                                     batch_take,
    output logic                                     batch_busy,
    output logic                                     batch_ready,
    output logic  [  NUM_SLOTS-1:0]                  batch_valid,
    output logic  [  NUM_SLOTS-1:0][   COLLAR_W-1:0] batch_mem,
    output desc_t [  NUM_SLOTS-1:0]                  batch_desc,
    output logic  [  NUM_SLOTS-1:0][SPARE_CNT_W-1:0] batch_rows,
    output logic  [  NUM_SLOTS-1:0][SPARE_CNT_W-1:0] batch_cols,
    output logic  [BATCH_CNT_W-1:0]                  batch_count,
    output logic  [   BUDGET_W-1:0]                  batch_weight,
    output logic  [NUM_COLLARS-1:0]                  batch_mask
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================
  // The queue holds a whole first batch, and at least four entries so that
  // one memory can start per cycle behind the two reads in flight.
  localparam int unsigned QUEUE_MIN = (NUM_SLOTS > 4) ? NUM_SLOTS : 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_MIN);
  localparam int unsigned QUEUE_DEPTH = 1 << QUEUE_W;
  localparam int unsigned FLIGHT = 2;
  localparam int unsigned COUNT_W = QUEUE_W + 2;

  typedef struct packed {
    logic [COLLAR_W-1:0]    mem;
    desc_t                  desc;
    logic [SPARE_CNT_W-1:0] rows;
    logic [SPARE_CNT_W-1:0] cols;
  } entry_t;

  // A load discards everything downstream of the pick, like a flush.
  logic discard;

  assign discard = flush || load;

  // ===========================================================================
  // Pick
  // ===========================================================================
  logic                pick_idle;
  logic                pick_valid;
  logic [COLLAR_W-1:0] pick_mem;
  logic                pick_take;

  hmb_sched_pick #(
      .WIDTH(NUM_COLLARS)
  ) u_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (load),
      .load_mask(load_mask),
      .flush    (flush),
      .changed  (changed),
      .idle     (pick_idle),
      .out_valid(pick_valid),
      .out_mem  (pick_mem),
      .out_take (pick_take)
  );

  // ===========================================================================
  // Descriptor check and read request
  // ===========================================================================
  // A raised request is held until the grant, as the port protocol requires,
  // even when read_en falls or the item is killed. A killed item's word is
  // dropped on return. Skips wait for skip_en, so none is reported while the
  // scheduler is idle.
  logic                 check_valid;
  logic                 check_killed;
  logic                 check_held;
  entry_t               check;
  logic                 check_over;
  logic                 check_skip;
  logic                 check_done;
  logic                 queue_room;
  logic   [COUNT_W-1:0] flight_count;
  logic   [  QUEUE_W:0] queue_count;

  assign check_over = check_valid && (BUDGET_W'(check.desc.weight) > budget);
  assign check_skip = check_over && skip_en && !discard;
  assign queue_room = (COUNT_W'(queue_count) + flight_count) < COUNT_W'(QUEUE_DEPTH);
  assign rrf_req    = check_valid && (check_held || (read_en && !check_over && queue_room));
  assign rrf_addr   = check.mem;
  assign check_done = check_skip || (rrf_req && rrf_gnt);
  assign pick_take  = pick_valid && (!check_valid || check_done) && !discard;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_held <= 1'b0;
    end else begin
      check_held <= rrf_req && !rrf_gnt;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid  <= 1'b0;
      check_killed <= 1'b0;
    end else if (discard) begin
      if (rrf_req && !rrf_gnt) begin
        check_killed <= 1'b1;
      end else begin
        check_valid <= 1'b0;
      end
    end else if (pick_take) begin
      check_valid  <= 1'b1;
      check_killed <= 1'b0;
    end else if (check_done) begin
      check_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take) begin
      check.mem  <= pick_mem;
      check.desc <= desc_of(pick_mem);
      check.rows <= desc_of(pick_mem).spare_rows;
      check.cols <= desc_of(pick_mem).spare_cols;
    end
  end

  assign skip_valid = check_skip;
  assign skip_mem   = check.mem;

  // ===========================================================================
  // Reads in flight
  // ===========================================================================
  logic   [FLIGHT-1:0] flight_valid;
  logic   [FLIGHT-1:0] flight_killed;
  entry_t [FLIGHT-1:0] flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid  <= '0;
      flight_killed <= '0;
    end else begin
      flight_valid[0]  <= rrf_req && rrf_gnt;
      flight_killed[0] <= check_killed || discard;
      flight_valid[1]  <= flight_valid[0];
      flight_killed[1] <= flight_killed[0] || discard;
    end
  end

  always_ff @(posedge clk) begin
    flight[0] <= check;
    flight[1] <= flight[0];
  end

  assign flight_count = COUNT_W'(flight_valid[0]) + COUNT_W'(flight_valid[1]);

  // ===========================================================================
  // Spares left
  // ===========================================================================
  logic   [SPARE_CNT_W-1:0] rows_used;
  logic   [SPARE_CNT_W-1:0] cols_used;
  entry_t                   ready_entry;
  logic                     return_push;
  logic                     ready_push;
  logic                     drop_now;

  // spares used, within the descriptor's own spares
  always_comb begin
    spare_use_t used;
    used      = spare_use_of(rrf_rdata, flight[1].rows, flight[1].cols);
    rows_used = used.rows;
    cols_used = used.cols;
  end

  assign return_push      = rrf_rvalid && flight_valid[1] && !flight_killed[1] && !discard;
  assign ready_push       = return_push && !drop_now;
  assign ready_entry.mem  = flight[1].mem;
  assign ready_entry.desc = flight[1].desc;
  assign ready_entry.rows = (flight[1].rows > rows_used) ? flight[1].rows - rows_used : '0;
  assign ready_entry.cols = (flight[1].cols > cols_used) ? flight[1].cols - cols_used : '0;

  // ===========================================================================
  // Ready queue
  // ===========================================================================
  // An entry that returns to an empty queue is the head in the same cycle.
  // Nothing starts in a cycle that discards the queue.
  entry_t [QUEUE_DEPTH-1:0] queue;
  logic   [    QUEUE_W-1:0] queue_write;
  logic   [    QUEUE_W-1:0] queue_read;
  logic                     queue_empty;
  logic                     queue_push;
  logic                     queue_pop;
  logic   [      QUEUE_W:0] queue_taken;
  logic   [      QUEUE_W:0] queued_batch;
  entry_t                   queue_head;
  entry_t                   head;

  assign queue_empty = (queue_count == '0);
  assign queue_push  = ready_push && !(queue_empty && head_pop);
  assign queue_pop   = head_pop && !queue_empty;
  assign queue_taken = batch_take ? queued_batch : (QUEUE_W + 1)'(queue_pop);

  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      queue_write <= '0;
      queue_read  <= '0;
      queue_count <= '0;
    end else begin
      queue_write <= queue_write + QUEUE_W'(queue_push);
      queue_read  <= queue_read + QUEUE_W'(queue_taken);
      queue_count <= queue_count + (QUEUE_W + 1)'(queue_push) - queue_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue[queue_write] <= ready_entry;
    end
  end

  assign queue_head = queue[queue_read];
  assign head       = queue_empty ? ready_entry : queue_head;
  assign head_valid = (!queue_empty || ready_push) && !discard;
  assign head_mem   = head.mem;
  assign head_desc  = head.desc;
  assign head_rows  = head.rows;
  assign head_cols  = head.cols;

  assign idle       = pick_idle && !check_valid && (flight_count == '0) && queue_empty;

  // ===========================================================================
  // First batch
  // ===========================================================================
  hmb_sched_batch #(
      .BATCH_CNT_W(BATCH_CNT_W)
  ) u_batch (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (load),
      .load_mask   (load_mask),
      .discard     (discard),
      .budget      (budget),
      .spare_use   (spare_use),
      .batch_en    (batch_en),
      .batch_take  (batch_take),
      .head_pop    (head_pop),
      .batch_busy  (batch_busy),
      .batch_ready (batch_ready),
      .batch_valid (batch_valid),
      .batch_mem   (batch_mem),
      .batch_desc  (batch_desc),
      .batch_rows  (batch_rows),
      .batch_cols  (batch_cols),
      .batch_count (batch_count),
      .batch_weight(batch_weight),
      .batch_mask  (batch_mask)
  );

  // ===========================================================================
  // Batch memories in the queue
  // ===========================================================================
  // The batch is picked beside the queue, which brings the same memories in
  // the same order. Those queued in the take cycle are popped, and those
  // still on the way are dropped when they return.
  logic [      QUEUE_W:0] batch_count_q;
  logic [BATCH_CNT_W-1:0] drop_left;

  assign batch_count_q = (QUEUE_W + 1)'(batch_count);
  assign queued_batch = (queue_count < batch_count_q) ? queue_count : batch_count_q;
  assign drop_now = return_push && (batch_take ? (queue_count < batch_count_q) : (drop_left != '0));

  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      drop_left <= '0;
    end else if (batch_take) begin
      drop_left <= BATCH_CNT_W'(batch_count_q - queued_batch - (QUEUE_W + 1)'(drop_now));
    end else if (drop_now) begin
      drop_left <= drop_left - 1'b1;
    end
  end

endmodule
