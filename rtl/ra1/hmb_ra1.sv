// =============================================================================
// hmb_ra1.sv : fault collection slice for one slot
// =============================================================================

module hmb_ra1
  import hmb_pkg::*;
#(
    parameter int unsigned SLOT = 0
) (
    input logic            clk,
    input logic            rst_n,
          hmb_slot_if.ra1  slot,
          hmb_afail_if.dst afail,
          hmb_fault_if.ra1 fault
);

  // ===========================================================================
  // Parameters
  // ===========================================================================
  // Four extra entries above the 32-cell store give every update four free
  // entries to insert into, so allocation never waits on this cycle's
  // removals. The capacity rule is applied to the cell count instead.
  localparam int unsigned PORTS = SPARE_COLS;
  localparam int unsigned ENTRIES = STORE_DEPTH + PORTS;
  localparam int unsigned PAIRS = ENTRIES * (ENTRIES - 1) / 2;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned TALLY_W = $clog2(ENTRIES + 1);
  localparam int unsigned TREE = 1 << $clog2(ENTRIES);
  localparam int unsigned LIMIT = PORTS + 1;

  function automatic int unsigned pair_index(input int unsigned low, input int unsigned high);
    return low * ENTRIES - low * (low + 1) / 2 + high - low - 1;
  endfunction

  function automatic logic [TALLY_W-1:0] tally(input logic [ENTRIES-1:0] bits);
    logic [TALLY_W-1:0] node[2*TREE];
    for (int n = 0; n < 2 * TREE; n++) begin
      node[n] = '0;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      node[TREE+e] = TALLY_W'(bits[e]);
    end
    for (int n = TREE - 1; n > 0; n--) begin
      node[n] = node[2*n] + node[2*n+1];
    end
    return node[1];
  endfunction

  function automatic logic [COUNT_W-1:0] tally_ports(input logic [PORTS-1:0] bits);
    logic [COUNT_W-1:0] sum;
    sum = '0;
    for (int j = 0; j < PORTS; j++) begin
      sum = sum + COUNT_W'(bits[j]);
    end
    return sum;
  endfunction

  // Saturating thermometer count: bit k-1 is set for k or more set bits. The
  // update stage compares counts only with spare budgets of at most four, so
  // PORTS + 1 levels are enough and the tree stays shallow.
  function automatic logic [LIMIT-1:0] at_least(input logic [ENTRIES-1:0] bits);
    logic [LIMIT-1:0] node [2*TREE];
    logic [  LIMIT:0] low;
    logic [  LIMIT:0] high;
    for (int n = 0; n < 2 * TREE; n++) begin
      node[n] = '0;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      node[TREE+e] = LIMIT'(bits[e]);
    end
    for (int n = TREE - 1; n > 0; n--) begin
      low  = {node[2*n], 1'b1};
      high = {node[2*n+1], 1'b1};
      for (int k = 1; k <= LIMIT; k++) begin
        node[n][k-1] = 1'b0;
        for (int i = 0; i <= k; i++) begin
          node[n][k-1] = node[n][k-1] || (low[i] && high[k-i]);
        end
      end
    end
    return node[1];
  endfunction

  // ===========================================================================
  // Slot inputs
  // ===========================================================================
  logic   start;
  afail_t fail_in;
  logic   take;

  assign start   = slot.start[SLOT];
  assign fail_in = afail.fail[SLOT];
  assign take    = fault.take[SLOT];

  // ===========================================================================
  // Capture, group and merge stages
  // ===========================================================================
  logic                         pick_valid;
  logic                         pick_last;
  logic [  ROW_W-1:0]           pick_row;
  logic [COUNT_W-1:0]           pick_count;
  logic [  PORTS-1:0][IO_W-1:0] pick_index;

  hmb_ra1_extract #(
      .PORTS  (PORTS),
      .COUNT_W(COUNT_W)
  ) u_extract (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (start),
      .fail_in  (fail_in),
      .out_valid(pick_valid),
      .out_last (pick_last),
      .out_row  (pick_row),
      .out_count(pick_count),
      .out_index(pick_index)
  );

  // ===========================================================================
  // Store and spare state
  // ===========================================================================
  logic [    ENTRIES-1:0]              entry_valid_q;
  logic [    ENTRIES-1:0][  ROW_W-1:0] entry_row_q;
  logic [    ENTRIES-1:0][   IO_W-1:0] entry_col_q;
  logic [    ENTRIES-1:0]              pivot_q;
  logic [      PAIRS-1:0]              share_q;
  logic [ SPARE_ROWS-1:0]              must_row_valid_q;
  logic [ SPARE_ROWS-1:0][  ROW_W-1:0] must_row_q;
  logic [ SPARE_COLS-1:0]              must_col_valid_q;
  logic [ SPARE_COLS-1:0][   IO_W-1:0] must_col_q;
  logic [SPARE_CNT_W-1:0]              rows_left_q;
  logic [SPARE_CNT_W-1:0]              cols_left_q;
  logic                                irreparable_q;
  logic                                final_q;
  logic                                changed_q;
  logic                                halt_q;
  logic [   COLLAR_W-1:0]              mem_q;

  // ===========================================================================
  // Insert targets
  // ===========================================================================
  // Port j writes the jth free entry of the current state. The targets depend
  // on registers only, so the store data, the pair matrix and the lookup
  // correction never wait for the update decision. Only the valid and pivot
  // bits take the decision.
  logic [      PORTS-1:0][ENTRIES-1:0] target;
  logic [    ENTRIES-1:0]              target_any;

  hmb_ra1_rank #(
      .WIDTH(ENTRIES),
      .RANKS(PORTS)
  ) u_free (
      .bits  (~entry_valid_q),
      .select(target)
  );

  always_comb begin
    target_any = '0;
    for (int j = 0; j < PORTS; j++) begin
      target_any = target_any | target[j];
    end
  end

  logic [PORTS-1:0][STORE_DEPTH-1:0] hole;

  for (genvar j = 0; j < PORTS; j++) begin : g_hole
    assign hole[j] = target[j][STORE_DEPTH-1:0];
  end

  // ===========================================================================
  // Lookup stage
  // ===========================================================================
  logic                            look_valid;
  logic                            look_last;
  logic [  ROW_W-1:0]              look_row;
  logic [COUNT_W-1:0]              look_count;
  logic [  PORTS-1:0][   IO_W-1:0] look_index;
  logic [ENTRIES-1:0]              look_row_hit;
  logic [  PORTS-1:0][ENTRIES-1:0] look_col_hit;

  logic [ENTRIES-1:0]              row_hit;
  logic [  PORTS-1:0][ENTRIES-1:0] col_hit;

  // Compare against the store as it stands and assume that every target of
  // the update in this cycle is written. The update stage masks the hits with
  // the valid bits, which then hold the removals and the targets really used.
  always_comb begin
    logic                        same_row;
    logic [PORTS-1:0][PORTS-1:0] same_io;

    same_row = pick_row == look_row;
    for (int j = 0; j < PORTS; j++) begin
      for (int p = 0; p < PORTS; p++) begin
        same_io[j][p] = pick_index[j] == look_index[p];
      end
    end

    for (int e = 0; e < ENTRIES; e++) begin
      row_hit[e] = (entry_valid_q[e] && (entry_row_q[e] == pick_row)) ||
                   (target_any[e] && same_row);
      for (int j = 0; j < PORTS; j++) begin
        col_hit[j][e] = entry_valid_q[e] && (entry_col_q[e] == pick_index[j]);
        for (int p = 0; p < PORTS; p++) begin
          col_hit[j][e] = col_hit[j][e] || (target[p][e] && same_io[j][p]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      look_valid <= 1'b0;
      look_last  <= 1'b0;
    end else begin
      look_valid <= pick_valid;
      look_last  <= pick_last;
    end
  end

  always_ff @(posedge clk) begin
    look_row     <= pick_row;
    look_count   <= pick_count;
    look_index   <= pick_index;
    look_row_hit <= row_hit;
    look_col_hit <= col_hit;
  end

  logic [ENTRIES-1:0]              row_match;
  logic [  PORTS-1:0][ENTRIES-1:0] col_match;

  assign row_match = look_row_hit & entry_valid_q;
  for (genvar j = 0; j < PORTS; j++) begin : g_col_match
    assign col_match[j] = look_col_hit[j] & entry_valid_q;
  end

  // ===========================================================================
  // Abort checks on the current state
  // ===========================================================================
  // Pivot count and capacity are checked on the state left by the previous
  // update. A failing check freezes the store from this cycle on. The check
  // gates only the final write enables, so it runs beside the update decision.
  // The store holds more than STORE_DEPTH cells when fewer than PORTS entries
  // are free, which is when the last port has no target.
  logic [TALLY_W-1:0] pivot_count;
  logic               pivot_abort;
  logic               store_over;
  logic               frozen;

  assign pivot_count = tally(pivot_q);
  assign pivot_abort = pivot_count > (TALLY_W'(rows_left_q) + TALLY_W'(cols_left_q));
  assign store_over  = target[PORTS-1] == '0;
  assign frozen      = irreparable_q || pivot_abort || store_over;

  // ===========================================================================
  // Update stage: drop and merge
  // ===========================================================================
  logic               row_in_must;
  logic [  PORTS-1:0] io_in;
  logic [  PORTS-1:0] io_in_must;
  logic [  PORTS-1:0] keep;
  logic [  PORTS-1:0] fresh;
  logic               wide;
  logic               active;
  logic [COUNT_W-1:0] keep_count;
  logic [COUNT_W-1:0] fresh_count;

  always_comb begin
    row_in_must = 1'b0;
    for (int s = 0; s < SPARE_ROWS; s++) begin
      row_in_must = row_in_must || (must_row_valid_q[s] && (must_row_q[s] == look_row));
    end

    for (int j = 0; j < PORTS; j++) begin
      io_in[j]      = look_count > COUNT_W'(j);
      io_in_must[j] = 1'b0;
      for (int s = 0; s < SPARE_COLS; s++) begin
        io_in_must[j] = io_in_must[j] || (must_col_valid_q[s] && (must_col_q[s] == look_index[j]));
      end
      keep[j]  = io_in[j] && !io_in_must[j];
      fresh[j] = keep[j] && ((row_match & col_match[j]) == '0);
    end
  end

  // A count above PORTS means the word holds more failing IOs than any spare
  // column budget can take, whatever the must-repair columns drop.
  assign wide        = look_count > COUNT_W'(PORTS);
  assign keep_count  = tally_ports(keep);
  assign fresh_count = tally_ports(fresh);
  assign active      = look_valid && !row_in_must && (wide || (keep != '0));

  // ===========================================================================
  // Update stage: promotion and spare use
  // ===========================================================================
  logic [  LIMIT-1:0]            row_at_least;
  logic [  PORTS-1:0][LIMIT-1:0] col_at_least;
  logic                          word_over;
  logic                          row_over;
  logic [  PORTS-1:0]            col_over;
  logic                          row_promote;
  logic [  PORTS-1:0]            col_promote;
  logic [COUNT_W-1:0]            col_needed;
  logic                          no_spare;
  logic                          commit;
  logic                          row_take;
  logic [  PORTS-1:0]            col_take;
  logic [  PORTS-1:0]            insert;

  assign row_at_least = at_least(row_match);
  for (genvar j = 0; j < PORTS; j++) begin : g_col_count
    assign col_at_least[j] = at_least(col_match[j]);
  end

  // Row: stored cells plus new cells above the spare columns left, that is
  // at least cols_left + 1 - fresh_count stored cells. Column: stored cells
  // plus one above the spare rows left, that is at least rows_left stored.
  always_comb begin
    row_over = fresh_count > COUNT_W'(cols_left_q);
    for (int k = 1; k <= LIMIT; k++) begin
      if (k + int'(fresh_count) == int'(cols_left_q) + 1) begin
        row_over = row_over || row_at_least[k-1];
      end
    end

    for (int j = 0; j < PORTS; j++) begin
      col_over[j] = rows_left_q == '0;
      for (int k = 1; k <= LIMIT; k++) begin
        if (k == int'(rows_left_q)) begin
          col_over[j] = col_over[j] || col_at_least[j][k-1];
        end
      end
      col_over[j] = col_over[j] && fresh[j];
    end
  end

  assign word_over   = wide || (keep_count > COUNT_W'(cols_left_q));
  assign row_promote = active && (word_over || row_over);
  assign col_promote = (active && !word_over) ? col_over : '0;
  assign col_needed  = tally_ports(col_promote);
  assign no_spare    = (row_promote && (rows_left_q == '0)) || (col_needed > COUNT_W'(cols_left_q));
  assign commit      = !no_spare && !frozen;
  assign row_take    = row_promote && commit;
  assign col_take    = commit ? col_promote : '0;
  assign insert      = (active && !word_over && !row_over && commit) ? (fresh & ~col_over) : '0;

  // ===========================================================================
  // Update stage: removal, allocation and pivots
  // ===========================================================================
  logic [  PORTS-1:0][ENTRIES-1:0] alloc;
  logic [ENTRIES-1:0]              alloc_any;
  logic [ENTRIES-1:0]              remove;
  logic [  PORTS-1:0]              new_pivot;

  always_comb begin
    logic row_has_pivot;
    logic pivot_placed;

    for (int e = 0; e < ENTRIES; e++) begin
      remove[e] = row_take && row_match[e];
      for (int j = 0; j < PORTS; j++) begin
        remove[e] = remove[e] || (col_take[j] && col_match[j][e]);
      end
    end

    alloc_any = '0;
    for (int j = 0; j < PORTS; j++) begin
      alloc[j]  = insert[j] ? target[j] : '0;
      alloc_any = alloc_any | alloc[j];
    end

    // New cells share one row, so at most one of them can become a pivot.
    row_has_pivot = (row_match & pivot_q) != '0;
    pivot_placed  = row_has_pivot;
    for (int j = 0; j < PORTS; j++) begin
      new_pivot[j] = insert[j] && !pivot_placed && ((col_match[j] & pivot_q) == '0);
      pivot_placed = pivot_placed || new_pivot[j];
    end
  end

  // ===========================================================================
  // Must-repair tables
  // ===========================================================================
  // Both tables fill from slot 0 up and never lose a line before the next
  // start, so the first free slot is the count of valid ones.
  logic [SPARE_ROWS-1:0]           must_row_write;
  logic [SPARE_COLS-1:0]           must_col_write;
  logic [SPARE_COLS-1:0][IO_W-1:0] must_col_next;

  always_comb begin
    logic [COUNT_W-1:0] next_slot;

    for (int s = 0; s < SPARE_ROWS; s++) begin
      must_row_write[s] = row_take && !must_row_valid_q[s] && ((s == 0) || must_row_valid_q[s-1]);
    end

    must_col_write = '0;
    must_col_next  = must_col_q;
    next_slot      = tally_ports(must_col_valid_q);
    for (int j = 0; j < PORTS; j++) begin
      if (col_take[j]) begin
        for (int s = 0; s < SPARE_COLS; s++) begin
          if (next_slot == COUNT_W'(s)) begin
            must_col_write[s] = 1'b1;
            must_col_next[s]  = look_index[j];
          end
        end
        next_slot = next_slot + 1'b1;
      end
    end
  end

  // ===========================================================================
  // State update
  // ===========================================================================
  logic changed;

  assign changed = (alloc_any != '0) || (remove != '0) || row_take || (col_take != '0) ||
                   (active && no_spare && !frozen) || (look_last && !final_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      pivot_q       <= '0;
    end else if (start) begin
      entry_valid_q <= '0;
      pivot_q       <= '0;
    end else begin
      entry_valid_q <= (entry_valid_q & ~remove) | alloc_any;
      for (int e = 0; e < ENTRIES; e++) begin
        pivot_q[e] <= pivot_q[e] && !remove[e];
        for (int j = 0; j < PORTS; j++) begin
          if (alloc[j][e]) begin
            pivot_q[e] <= new_pivot[j];
          end
        end
      end
    end
  end

  // Targets are written whether or not their port inserts. A target left
  // unused stays invalid, and its data is written again before it is used.
  // The port targets never overlap, so an entry takes its IO and its pair
  // bits as an OR over the ports rather than through a priority mux.
  logic [ENTRIES-1:0][IO_W-1:0] target_col;
  logic [PORTS-1:0][ENTRIES-1:0] mate;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      target_col[e] = '0;
      for (int j = 0; j < PORTS; j++) begin
        target_col[e] = target_col[e] | (target[j][e] ? look_index[j] : '0);
      end
    end

    for (int j = 0; j < PORTS; j++) begin
      mate[j] = row_match | col_match[j] | target_any;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (look_valid && target_any[e]) begin
        entry_row_q[e] <= look_row;
        entry_col_q[e] <= target_col[e];
      end
    end
  end

  // Row or column sharing between entries, kept for the single-cell filter.
  // A new cell shares with every entry it matched and with the other new
  // cells of its word.
  always_ff @(posedge clk) begin
    for (int a = 0; a < ENTRIES; a++) begin
      for (int b = a + 1; b < ENTRIES; b++) begin
        if (look_valid && (target_any[a] || target_any[b])) begin
          share_q[pair_index(a, b)] <= 1'b0;
          for (int j = 0; j < PORTS; j++) begin
            if ((target[j][a] && mate[j][b]) || (target[j][b] && mate[j][a])) begin
              share_q[pair_index(a, b)] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      must_row_valid_q <= '0;
      must_col_valid_q <= '0;
      rows_left_q      <= '0;
      cols_left_q      <= '0;
      irreparable_q    <= 1'b0;
      final_q          <= 1'b0;
      changed_q        <= 1'b0;
      halt_q           <= 1'b0;
      mem_q            <= '0;
    end else if (start) begin
      must_row_valid_q <= '0;
      must_col_valid_q <= '0;
      rows_left_q      <= slot.rows_avail[SLOT];
      cols_left_q      <= slot.cols_avail[SLOT];
      irreparable_q    <= 1'b0;
      final_q          <= 1'b0;
      changed_q        <= 1'b1;
      halt_q           <= 1'b0;
      mem_q            <= slot.mem[SLOT];
    end else begin
      rows_left_q      <= rows_left_q - SPARE_CNT_W'(row_take);
      cols_left_q      <= cols_left_q - SPARE_CNT_W'(tally_ports(col_take));
      irreparable_q    <= frozen || (active && no_spare);
      final_q          <= final_q || look_last;
      changed_q        <= changed;
      halt_q           <= frozen && slot.abort_stop_en;

      must_row_valid_q <= must_row_valid_q | must_row_write;
      must_col_valid_q <= must_col_valid_q | must_col_write;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SPARE_ROWS; s++) begin
      if (must_row_write[s]) begin
        must_row_q[s] <= look_row;
      end
    end
    for (int s = 0; s < SPARE_COLS; s++) begin
      if (must_col_write[s]) begin
        must_col_q[s] <= must_col_next[s];
      end
    end
  end

  // ===========================================================================
  // Published state and halt
  // ===========================================================================
  fault_state_t state;

  hmb_ra1_publish #(
      .ENTRIES(ENTRIES),
      .PAIRS  (PAIRS)
  ) u_publish (
      .clk           (clk),
      .rst_n         (rst_n),
      .changed       (changed_q),
      .entry_valid   (entry_valid_q),
      .entry_row     (entry_row_q),
      .entry_col     (entry_col_q),
      .share         (share_q),
      .hole          (hole),
      .irreparable   (frozen),
      .final_state   (final_q),
      .mem           (mem_q),
      .rows_left     (rows_left_q),
      .cols_left     (cols_left_q),
      .must_row_valid(must_row_valid_q),
      .must_row      (must_row_q),
      .must_col_valid(must_col_valid_q),
      .must_col      (must_col_q),
      .state         (state)
  );

  assign fault.state[SLOT] = state;
  assign slot.halt[SLOT]   = halt_q;

  logic unused_inputs;
  assign unused_inputs = ^{fail_in.where.col, fail_in.where.elem, fail_in.where.op,
                           fail_in.where.loop, take, slot.desc[SLOT],
                           slot.mode[SLOT]};

endmodule
