// =============================================================================
// hmb_sched_slots.sv : slot occupancy, power budget and start
// =============================================================================

module hmb_sched_slots
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // start permission and run setting
    input logic                     allow,
    input run_mode_e                mode,
    input logic      [BUDGET_W-1:0] budget,

    // queue head
    input  logic                    head_valid,
    input  logic  [   COLLAR_W-1:0] head_mem,
    input  desc_t                   head_desc,
    input  logic  [SPARE_CNT_W-1:0] head_rows,
    input  logic  [SPARE_CNT_W-1:0] head_cols,
    output logic                    head_pop,

    // first batch, all slots at once
    input logic                                   batch_take,
    input logic  [NUM_SLOTS-1:0]                  batch_valid,
    input logic  [NUM_SLOTS-1:0][   COLLAR_W-1:0] batch_mem,
    input desc_t [NUM_SLOTS-1:0]                  batch_desc,
    input logic  [NUM_SLOTS-1:0][SPARE_CNT_W-1:0] batch_rows,
    input logic  [NUM_SLOTS-1:0][SPARE_CNT_W-1:0] batch_cols,
    input logic  [ BUDGET_W-1:0]                  batch_weight,

    // slot side
    hmb_slot_if.sched slot,

    // occupancy
    output logic slots_idle
);

  // ===========================================================================
  // Parameters
  // ===========================================================================
  localparam int unsigned SLOT_IDX_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  logic [  WEIGHT_W-1:0]               head_weight;
  logic [ NUM_SLOTS-1:0]               slot_busy;
  logic [ NUM_SLOTS-1:0]               released;
  logic [ NUM_SLOTS-1:0][WEIGHT_W-1:0] slot_weight;
  logic [  BUDGET_W-1:0]               released_weight;
  logic                                free_found;
  logic [SLOT_IDX_W-1:0]               free_slot;
  logic [  BUDGET_W-1:0]               weight_used;
  logic [    BUDGET_W:0]               weight_after;
  logic [  BUDGET_W-1:0]               weight_kept;
  logic [  BUDGET_W-1:0]               weight_added;
  logic                                fits;

  assign head_weight = head_desc.weight;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      released[s] = slot.released[s] && slot_busy[s];
    end
  end

  // released weight as a balanced adder tree
  localparam int unsigned SUM_LEVELS = SLOT_IDX_W;
  localparam int unsigned SUM_LEAVES = 1 << SUM_LEVELS;

  for (genvar level = 0; level <= SUM_LEVELS; level++) begin : g_sum
    localparam int unsigned NODES = SUM_LEAVES >> level;

    logic [NODES-1:0][BUDGET_W-1:0] partial;

    if (level == 0) begin : g_leaf
      for (genvar leaf = 0; leaf < NODES; leaf++) begin : g_node
        if (leaf < NUM_SLOTS) begin : g_weight
          assign partial[leaf] = released[leaf] ? BUDGET_W'(slot_weight[leaf]) : '0;
        end else begin : g_pad
          assign partial[leaf] = '0;
        end
      end
    end else begin : g_add
      for (genvar node = 0; node < NODES; node++) begin : g_node
        assign partial[node] = g_sum[level-1].partial[2*node] + g_sum[level-1].partial[2*node+1];
      end
    end
  end

  assign released_weight = g_sum[SUM_LEVELS].partial[0];

  hmb_sched_ffs #(
      .WIDTH  (NUM_SLOTS),
      .INDEX_W(SLOT_IDX_W)
  ) u_free (
      .mask (~slot_busy),
      .found(free_found),
      .index(free_slot)
  );

  // Both next values of the weight in use are formed beside the fit check,
  // so the start decision only selects between them.
  assign weight_after = {1'b0, weight_used} + (BUDGET_W + 1)'(head_weight);
  assign fits         = (weight_after <= {1'b0, budget});
  assign weight_kept  = weight_used - released_weight;
  assign weight_added = weight_after[BUDGET_W-1:0] - released_weight;
  assign head_pop     = allow && head_valid && free_found && fits;
  assign slots_idle   = (slot_busy == '0);

  // Slot s takes either the queue head, when it is the lowest free slot, or
  // batch entry s. A batch is taken only while every slot is free, so batch
  // entry s is also the lowest free slot of its turn.
  logic [NUM_SLOTS-1:0] head_to;
  logic [NUM_SLOTS-1:0] batch_to;
  logic [NUM_SLOTS-1:0] take;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      head_to[s]  = head_pop && (free_slot == SLOT_IDX_W'(s));
      batch_to[s] = batch_take && batch_valid[s];
      take[s]     = head_to[s] || batch_to[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy   <= '0;
      slot_weight <= '0;
      weight_used <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (batch_to[s]) begin
          slot_busy[s]   <= 1'b1;
          slot_weight[s] <= batch_desc[s].weight;
        end else if (head_to[s]) begin
          slot_busy[s]   <= 1'b1;
          slot_weight[s] <= head_weight;
        end else if (released[s]) begin
          slot_busy[s] <= 1'b0;
        end
      end
      if (batch_take) begin
        weight_used <= batch_weight;
      end else begin
        weight_used <= head_pop ? weight_added : weight_kept;
      end
    end
  end

  // ===========================================================================
  // Start
  // ===========================================================================
  logic [NUM_SLOTS-1:0] start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start <= '0;
    end else begin
      start <= take;
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    logic      [   COLLAR_W-1:0] mem;
    desc_t                       desc;
    run_mode_e                   run_mode;
    logic      [SPARE_CNT_W-1:0] rows_avail;
    logic      [SPARE_CNT_W-1:0] cols_avail;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        mem        <= '0;
        desc       <= '0;
        run_mode   <= MODE_TEST;
        rows_avail <= '0;
        cols_avail <= '0;
      end else if (batch_to[s]) begin
        mem        <= batch_mem[s];
        desc       <= batch_desc[s];
        run_mode   <= mode;
        rows_avail <= batch_rows[s];
        cols_avail <= batch_cols[s];
      end else if (head_to[s]) begin
        mem        <= head_mem;
        desc       <= head_desc;
        run_mode   <= mode;
        rows_avail <= head_rows;
        cols_avail <= head_cols;
      end
    end

    assign slot.start[s]      = start[s];
    assign slot.mem[s]        = mem;
    assign slot.desc[s]       = desc;
    assign slot.mode[s]       = run_mode;
    assign slot.rows_avail[s] = rows_avail;
    assign slot.cols_avail[s] = cols_avail;
  end

endmodule
