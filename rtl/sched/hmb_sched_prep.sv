// =============================================================================
// hmb_sched_prep.sv : next-memory pick, spare count read and queue
// =============================================================================

module hmb_sched_prep
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // round control
    input  logic                   load,
    input  logic [NUM_COLLARS-1:0] load_mask,
    input  logic                   flush,
    input  logic [   BUDGET_W-1:0] budget,
    output logic                   idle,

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
    output logic                   head_valid,
    output logic [   COLLAR_W-1:0] head_mem,
    output logic [   WEIGHT_W-1:0] head_weight,
    output logic [SPARE_CNT_W-1:0] head_rows,
    output logic [SPARE_CNT_W-1:0] head_cols,
    input  logic                   head_pop
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================
  localparam int unsigned MEM_IDX_W = (NUM_COLLARS > 1) ? $clog2(NUM_COLLARS) : 1;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned FLIGHT = 2;

  typedef struct packed {
    logic                   valid;
    logic                   killed;
    logic [COLLAR_W-1:0]    mem;
    logic [WEIGHT_W-1:0]    weight;
    logic [SPARE_CNT_W-1:0] rows;
    logic [SPARE_CNT_W-1:0] cols;
  } item_t;

  typedef struct packed {
    logic [COLLAR_W-1:0]    mem;
    logic [WEIGHT_W-1:0]    weight;
    logic [SPARE_CNT_W-1:0] rows;
    logic [SPARE_CNT_W-1:0] cols;
  } entry_t;

  // ===========================================================================
  // Pending mask and pick
  // ===========================================================================
  logic [NUM_COLLARS-1:0] pending;
  logic [NUM_COLLARS-1:0] candidates;
  logic                   next_found;
  logic [  MEM_IDX_W-1:0] next_index;
  logic                   pick_valid;
  logic [   COLLAR_W-1:0] pick_mem;
  logic                   pick_take;
  logic                   pick_load;

  hmb_sched_ffs #(
      .WIDTH  (NUM_COLLARS),
      .INDEX_W(MEM_IDX_W)
  ) u_next (
      .mask (candidates),
      .found(next_found),
      .index(next_index)
  );

  // The first memory is picked straight from the new mask, one cycle early.
  assign candidates = load ? load_mask : pending;
  assign pick_load  = next_found && !flush && (load || !pick_valid || pick_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending    <= '0;
      pick_valid <= 1'b0;
      pick_mem   <= '0;
    end else if (flush) begin
      pending    <= '0;
      pick_valid <= 1'b0;
    end else begin
      pending <= candidates;
      if (pick_load) begin
        pending[next_index] <= 1'b0;
        pick_mem            <= COLLAR_W'(next_index);
      end
      pick_valid <= pick_load || (pick_valid && !pick_take && !load);
    end
  end

  // ===========================================================================
  // Descriptor check and read request
  // ===========================================================================
  // A killed item that has raised its request keeps it until the grant, as
  // the port protocol requires, and its word is dropped on return.
  item_t              check;
  logic               check_skip;
  logic               check_done;
  logic               queue_room;
  logic  [       2:0] flight_count;
  logic  [ QUEUE_W:0] queue_count;
  item_t [FLIGHT-1:0] flight;

  assign check_skip = check.valid && (BUDGET_W'(check.weight) > budget);
  assign queue_room = (3'(queue_count) + flight_count) < 3'(QUEUE_DEPTH);
  assign rrf_req    = check.valid && !check_skip && queue_room;
  assign rrf_addr   = check.mem;
  assign check_done = check_skip || (rrf_req && rrf_gnt);
  assign pick_take  = pick_valid && (!check.valid || check_done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check <= '0;
    end else if (pick_take && !flush) begin
      check.valid  <= 1'b1;
      check.killed <= 1'b0;
      check.mem    <= pick_mem;
      check.weight <= desc_of(pick_mem).weight;
      check.rows   <= desc_of(pick_mem).spare_rows;
      check.cols   <= desc_of(pick_mem).spare_cols;
    end else if (check_done || (flush && !rrf_req)) begin
      check.valid <= 1'b0;
    end else if (flush) begin
      check.killed <= 1'b1;
    end
  end

  assign skip_valid = check_skip && !check.killed && !flush;
  assign skip_mem   = check.mem;

  // ===========================================================================
  // Reads in flight
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight <= '0;
    end else begin
      flight[0]        <= rrf_req && rrf_gnt ? check : '0;
      flight[0].killed <= check.killed || flush;
      flight[1]        <= flight[0];
      if (flush) begin
        flight[1].killed <= 1'b1;
      end
    end
  end

  assign flight_count = 3'(flight[0].valid) + 3'(flight[1].valid);

  // ===========================================================================
  // Spares left
  // ===========================================================================
  logic   [SPARE_CNT_W-1:0] rows_used;
  logic   [SPARE_CNT_W-1:0] cols_used;
  entry_t                   ready_entry;
  logic                     ready_push;

  always_comb begin
    rows_used = '0;
    cols_used = '0;
    for (int spare = 0; spare < SPARE_ROWS; spare++) begin
      rows_used = rows_used + SPARE_CNT_W'(rrf_rdata.row[spare].valid);
    end
    for (int spare = 0; spare < SPARE_COLS; spare++) begin
      cols_used = cols_used + SPARE_CNT_W'(rrf_rdata.col[spare].valid);
    end
  end

  assign ready_push         = rrf_rvalid && flight[1].valid && !flight[1].killed && !flush;
  assign ready_entry.mem    = flight[1].mem;
  assign ready_entry.weight = flight[1].weight;
  assign ready_entry.rows   = (flight[1].rows > rows_used) ? flight[1].rows - rows_used : '0;
  assign ready_entry.cols   = (flight[1].cols > cols_used) ? flight[1].cols - cols_used : '0;

  // ===========================================================================
  // Ready queue
  // ===========================================================================
  entry_t [QUEUE_DEPTH-1:0] queue;
  logic   [    QUEUE_W-1:0] queue_write;
  logic   [    QUEUE_W-1:0] queue_read;
  entry_t                   queue_head;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      queue_write <= '0;
      queue_read  <= '0;
      queue_count <= '0;
    end else begin
      queue_write <= queue_write + QUEUE_W'(ready_push);
      queue_read  <= queue_read + QUEUE_W'(head_pop);
      queue_count <= queue_count + (QUEUE_W + 1)'(ready_push) - (QUEUE_W + 1)'(head_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (ready_push) begin
      queue[queue_write] <= ready_entry;
    end
  end

  assign queue_head = queue[queue_read];
  assign head_valid = (queue_count != '0);
  assign head_mem = queue_head.mem;
  assign head_weight = queue_head.weight;
  assign head_rows = queue_head.rows;
  assign head_cols = queue_head.cols;

  assign idle = (pending == '0) && !pick_valid && !check.valid && (flight_count == '0) &&
                (queue_count == '0);

endmodule
