// =============================================================================
// hmb_sched_batch.sv : first batch pick from the enable mask
// =============================================================================

module hmb_sched_batch
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter int unsigned BATCH_CNT_W = $clog2(NUM_SLOTS + 1),
    parameter int unsigned GROUP_W     = 16
) (
    input logic clk,
    input logic rst_n,

    // restart
    input logic                   load,
    input logic [NUM_COLLARS-1:0] load_mask,
    input logic                   discard,
    input logic [   BUDGET_W-1:0] budget,

    // spare use of every memory
    input spare_use_t [NUM_COLLARS-1:0] spare_use,

    // batch
    input  logic                                     batch_en,
    input  logic                                     batch_take,
    input  logic                                     head_pop,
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
  // Counts of enabled memories are thermometer codes of NUM_SLOTS bits that
  // saturate at NUM_SLOTS, so a sum is one AND-OR level and no carry chain.
  localparam int unsigned GROUP_BITS = (NUM_COLLARS < GROUP_W) ? NUM_COLLARS : GROUP_W;
  localparam int unsigned NUM_GROUPS = (NUM_COLLARS + GROUP_BITS - 1) / GROUP_BITS;
  localparam int unsigned PAD_W = NUM_GROUPS * GROUP_BITS;
  localparam int unsigned SCAN_LEVELS = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned MEM_IDX_W = (NUM_COLLARS > 1) ? $clog2(NUM_COLLARS) : 1;
  localparam int unsigned SUM_W = BUDGET_W + BATCH_CNT_W;
  localparam int unsigned STAGES = 5;

  typedef logic [NUM_SLOTS-1:0] therm_t;

  function automatic therm_t therm_add(therm_t a, therm_t b);
    therm_add = a | b;
    for (int k = 1; k < NUM_SLOTS; k++) begin
      for (int i = 0; i < k; i++) begin
        therm_add[k] = therm_add[k] | (a[i] & b[k-1-i]);
      end
    end
  endfunction

  // Memories whose index has bit k set, one mask per index bit
  function automatic logic [COLLAR_W-1:0][PAD_W-1:0] index_masks();
    index_masks = '0;
    for (int m = 0; m < PAD_W; m++) begin
      for (int k = 0; k < COLLAR_W; k++) begin
        index_masks[k][m] = ((m >> k) & 1) != 0;
      end
    end
  endfunction

  localparam logic [COLLAR_W-1:0][PAD_W-1:0] INDEX_BITS = index_masks();

  function automatic therm_t therm_inc(therm_t a);
    therm_inc = (a << 1) | therm_t'(1);
  endfunction

  // ===========================================================================
  // Stage valid
  // ===========================================================================
  // A load starts the pipe over, and the outputs stay until the next load,
  // flush, start or pop.
  logic [STAGES-1:0] stage_valid;
  logic              clear;

  assign clear = discard || batch_take || head_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (discard) begin
      stage_valid <= STAGES'(load);
    end else begin
      stage_valid[0] <= 1'b0;
      for (int s = 1; s < STAGES - 1; s++) begin
        stage_valid[s] <= stage_valid[s-1];
      end
      stage_valid[STAGES-1] <= (stage_valid[STAGES-1] || stage_valid[STAGES-2]) && !clear;
    end
  end

  // ===========================================================================
  // Stage 0: count inside each group
  // ===========================================================================
  logic   [ NUM_GROUPS-1:0][GROUP_BITS-1:0] mask_in;
  therm_t [ NUM_GROUPS-1:0][GROUP_BITS-1:0] local_d;
  therm_t [ NUM_GROUPS-1:0]                 total_d;
  logic   [ NUM_GROUPS-1:0][GROUP_BITS-1:0] mask_q;
  therm_t [ NUM_GROUPS-1:0][GROUP_BITS-1:0] local_q;
  therm_t [ NUM_GROUPS-1:0]                 total_q;
  logic   [NUM_COLLARS-1:0]                 fits;

  // Memories over BUDGET are skipped in the run, so they take no rank. Each
  // compare is against the constant weight of its collar.
  for (genvar m = 0; m < NUM_COLLARS; m++) begin : g_fits
    assign fits[m] = (BUDGET_W'(desc_of(COLLAR_W'(m)).weight) <= budget);
  end

  assign mask_in = PAD_W'(load_mask & fits);

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      total_d[g] = '0;
      for (int b = 0; b < GROUP_BITS; b++) begin
        local_d[g][b] = total_d[g];
        if (mask_in[g][b]) begin
          total_d[g] = therm_inc(total_d[g]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      mask_q  <= mask_in;
      local_q <= local_d;
      total_q <= total_d;
    end
  end

  // ===========================================================================
  // Stage 1: count below each group
  // ===========================================================================
  therm_t [ SCAN_LEVELS:0][NUM_GROUPS-1:0] scan;
  therm_t [NUM_GROUPS-1:0]                 base_q;

  assign scan[0] = total_q;

  for (genvar l = 0; l < SCAN_LEVELS; l++) begin : g_level
    for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
      if (g >= (1 << l)) begin : g_add
        assign scan[l+1][g] = therm_add(scan[l][g], scan[l][g-(1<<l)]);
      end else begin : g_pass
        assign scan[l+1][g] = scan[l][g];
      end
    end
  end

  if (NUM_GROUPS > 1) begin : g_base
    always_ff @(posedge clk) begin
      base_q <= {scan[SCAN_LEVELS][NUM_GROUPS-2:0], therm_t'(0)};
    end
  end else begin : g_one_group
    logic unused_scan;

    assign unused_scan = ^scan;

    always_ff @(posedge clk) begin
      base_q <= '0;
    end
  end

  // ===========================================================================
  // Stage 2: rank of every memory
  // ===========================================================================
  // Memory i is batch candidate r when it is enabled and exactly r enabled
  // memories lie below it. The ranks are generate blocks and the index is an
  // OR per bit, so no procedural loop runs over every memory.
  logic [NUM_SLOTS-1:0][   PAD_W-1:0] hit;
  logic [NUM_SLOTS-1:0]               pick_found_d;
  logic [NUM_SLOTS-1:0][COLLAR_W-1:0] pick_mem_d;
  logic [NUM_SLOTS-1:0]               pick_found_q;
  logic [NUM_SLOTS-1:0][COLLAR_W-1:0] pick_mem_q;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_rank_group
    for (genvar b = 0; b < GROUP_BITS; b++) begin : g_rank_bit
      therm_t rank;

      assign rank = therm_add(base_q[g], local_q[g][b]);

      for (genvar r = 0; r < NUM_SLOTS; r++) begin : g_rank
        if (r == 0) begin : g_first
          assign hit[r][g*GROUP_BITS+b] = mask_q[g][b] && !rank[0];
        end else begin : g_next
          assign hit[r][g*GROUP_BITS+b] = mask_q[g][b] && !rank[r] && rank[r-1];
        end
      end
    end
  end

  for (genvar r = 0; r < NUM_SLOTS; r++) begin : g_pick
    assign pick_found_d[r] = |hit[r];

    for (genvar k = 0; k < COLLAR_W; k++) begin : g_index_bit
      assign pick_mem_d[r][k] = |(hit[r] & INDEX_BITS[k]);
    end
  end

  always_ff @(posedge clk) begin
    pick_found_q <= pick_found_d;
    pick_mem_q   <= pick_mem_d;
  end

  // ===========================================================================
  // Stage 3: descriptor and spares left
  // ===========================================================================
  logic       [NUM_SLOTS-1:0]                  cand_found_q;
  logic       [NUM_SLOTS-1:0][   COLLAR_W-1:0] cand_mem_q;
  desc_t      [NUM_SLOTS-1:0]                  cand_desc_q;
  logic       [NUM_SLOTS-1:0][SPARE_CNT_W-1:0] cand_rows_q;
  logic       [NUM_SLOTS-1:0][SPARE_CNT_W-1:0] cand_cols_q;
  desc_t      [NUM_SLOTS-1:0]                  cand_desc_d;
  spare_use_t [NUM_SLOTS-1:0]                  cand_use_d;

  for (genvar r = 0; r < NUM_SLOTS; r++) begin : g_cand
    assign cand_desc_d[r] = desc_of(pick_mem_q[r]);
    assign cand_use_d[r]  = spare_use[pick_mem_q[r][MEM_IDX_W-1:0]];

    always_ff @(posedge clk) begin
      cand_found_q[r] <= pick_found_q[r];
      cand_mem_q[r] <= pick_mem_q[r];
      cand_desc_q[r] <= cand_desc_d[r];
      cand_rows_q[r]  <= (cand_desc_d[r].spare_rows > cand_use_d[r].rows)
          ? cand_desc_d[r].spare_rows - cand_use_d[r].rows : '0;
      cand_cols_q[r]  <= (cand_desc_d[r].spare_cols > cand_use_d[r].cols)
          ? cand_desc_d[r].spare_cols - cand_use_d[r].cols : '0;
    end
  end

  // ===========================================================================
  // Stage 4: budget
  // ===========================================================================
  // The first candidate that does not fit closes the batch, which keeps the
  // strict order. BUDGET is constant here because a change of it reloads.
  logic [  NUM_SLOTS-1:0] join_d;
  logic [BATCH_CNT_W-1:0] count_d;
  logic [   BUDGET_W-1:0] weight_d;
  logic [NUM_COLLARS-1:0] mask_d;

  always_comb begin
    logic [SUM_W-1:0] sum;
    logic             open;
    sum      = '0;
    open     = 1'b1;
    count_d  = '0;
    weight_d = '0;
    mask_d   = '0;
    for (int r = 0; r < NUM_SLOTS; r++) begin
      sum       = sum + SUM_W'(cand_desc_q[r].weight);
      open      = open && cand_found_q[r] && (sum <= SUM_W'(budget));
      join_d[r] = open;
      if (open) begin
        count_d  = BATCH_CNT_W'(r + 1);
        weight_d = sum[BUDGET_W-1:0];
        mask_d   = mask_d | (NUM_COLLARS'(1) << cand_mem_q[r][MEM_IDX_W-1:0]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      batch_valid  <= '0;
      batch_count  <= '0;
      batch_weight <= '0;
      batch_mask   <= '0;
    end else if (stage_valid[STAGES-2]) begin
      batch_valid  <= join_d;
      batch_count  <= count_d;
      batch_weight <= weight_d;
      batch_mask   <= mask_d;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[STAGES-2]) begin
      batch_mem  <= cand_mem_q;
      batch_desc <= cand_desc_q;
      batch_rows <= cand_rows_q;
      batch_cols <= cand_cols_q;
    end
  end

  assign batch_busy  = load || (stage_valid[STAGES-2:0] != '0);
  assign batch_ready = stage_valid[STAGES-1] && batch_valid[0] && batch_en && !discard;

endmodule
