// =============================================================================
// hmb_ra1_publish.sv : versioned fault state snapshot
// =============================================================================

module hmb_ra1_publish
  import hmb_pkg::*;
#(
    parameter int unsigned ENTRIES = STORE_DEPTH + SPARE_COLS,
    parameter int unsigned PAIRS   = ENTRIES * (ENTRIES - 1) / 2,
    parameter int unsigned EXTRA   = ENTRIES - STORE_DEPTH
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            changed,
    input  logic         [    ENTRIES-1:0]                  entry_valid,
    input  logic         [    ENTRIES-1:0][      ROW_W-1:0] entry_row,
    input  logic         [    ENTRIES-1:0][       IO_W-1:0] entry_col,
    input  logic         [      PAIRS-1:0]                  share,
    input  logic         [      EXTRA-1:0][STORE_DEPTH-1:0] hole,
    input  logic                                            irreparable,
    input  logic                                            final_state,
    input  logic         [   COLLAR_W-1:0]                  mem,
    input  logic         [SPARE_CNT_W-1:0]                  rows_left,
    input  logic         [SPARE_CNT_W-1:0]                  cols_left,
    input  logic         [ SPARE_ROWS-1:0]                  must_row_valid,
    input  logic         [ SPARE_ROWS-1:0][      ROW_W-1:0] must_row,
    input  logic         [ SPARE_COLS-1:0]                  must_col_valid,
    input  logic         [ SPARE_COLS-1:0][       IO_W-1:0] must_col,
    output fault_state_t                                    state
);

  function automatic int unsigned pair_index(input int unsigned low, input int unsigned high);
    return low * ENTRIES - low * (low + 1) / 2 + high - low - 1;
  endfunction

  // ===========================================================================
  // Single faulty cells
  // ===========================================================================
  logic [ENTRIES-1:0] single;

  always_comb begin
    logic [ENTRIES-1:0] mates;

    for (int e = 0; e < ENTRIES; e++) begin
      mates = '0;
      for (int f = 0; f < ENTRIES; f++) begin
        if (f < e) begin
          mates[f] = share[pair_index(f, e)];
        end else if (f > e) begin
          mates[f] = share[pair_index(e, f)];
        end
      end
      single[e] = entry_valid[e] && ((mates & entry_valid) == '0);
    end
  end

  // ===========================================================================
  // Compaction into the published store
  // ===========================================================================
  // The extra entries only hold cells inserted while the lower store had too
  // few free entries. The kth valid extra entry is placed in the kth hole of
  // the lower store, so the published cells never need more than the store.
  // The holes are the insert targets below the extra entries, because the
  // update stage ranks the free entries from entry 0 up. Invalid cells are
  // published as zero, because the row and IO of a free entry can change while
  // the state does not.
  logic [EXTRA-1:0][EXTRA-1:0] extra_rank;
  cell_t [EXTRA-1:0] extra_cell;
  cell_t [EXTRA-1:0] ranked_cell;
  cell_t [STORE_DEPTH-1:0] cells;

  hmb_ra1_rank #(
      .WIDTH(EXTRA),
      .RANKS(EXTRA)
  ) u_extras (
      .bits  (entry_valid[ENTRIES-1:STORE_DEPTH]),
      .select(extra_rank)
  );

  always_comb begin
    for (int x = 0; x < EXTRA; x++) begin
      extra_cell[x] = '{
          valid: 1'b1,
          single: single[STORE_DEPTH+x],
          row: entry_row[STORE_DEPTH+x],
          col: entry_col[STORE_DEPTH+x]
      };
    end

    // extras by rank, then ranks into holes
    for (int k = 0; k < EXTRA; k++) begin
      ranked_cell[k] = '0;
      for (int x = 0; x < EXTRA; x++) begin
        ranked_cell[k] = ranked_cell[k] | (extra_rank[k][x] ? extra_cell[x] : '0);
      end
    end

    for (int e = 0; e < STORE_DEPTH; e++) begin
      cells[e] = '0;
      if (entry_valid[e]) begin
        cells[e] = '{valid: 1'b1, single: single[e], row: entry_row[e], col: entry_col[e]};
      end
      for (int k = 0; k < EXTRA; k++) begin
        cells[e] = cells[e] | (hole[k][e] ? ranked_cell[k] : '0);
      end
    end
  end

  // ===========================================================================
  // Must-repair lines
  // ===========================================================================
  // Line addresses are not reset, so an unused entry is published as zero to
  // keep the snapshot constant between version steps.
  logic [SPARE_ROWS-1:0][ROW_W-1:0] must_row_pub;
  logic [SPARE_COLS-1:0][ IO_W-1:0] must_col_pub;

  always_comb begin
    for (int s = 0; s < SPARE_ROWS; s++) begin
      must_row_pub[s] = must_row_valid[s] ? must_row[s] : '0;
    end
    for (int s = 0; s < SPARE_COLS; s++) begin
      must_col_pub[s] = must_col_valid[s] ? must_col[s] : '0;
    end
  end

  // ===========================================================================
  // Snapshot register
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= '0;
    end else begin
      state.version        <= state.version + VER_W'(changed);
      state.final_state    <= final_state;
      state.irreparable    <= irreparable;
      state.mem            <= mem;
      state.rows_left      <= rows_left;
      state.cols_left      <= cols_left;
      state.must_row_valid <= must_row_valid;
      state.must_row       <= must_row_pub;
      state.must_col_valid <= must_col_valid;
      state.must_col       <= must_col_pub;
      state.cells          <= cells;
    end
  end

endmodule
