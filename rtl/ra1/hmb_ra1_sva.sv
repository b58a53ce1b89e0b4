// =============================================================================
// hmb_ra1_sva.sv : fault collection slice checks
// =============================================================================

module hmb_ra1_sva
  import hmb_pkg::*;
#(
    parameter int unsigned ENTRIES = STORE_DEPTH + SPARE_COLS,
    parameter int unsigned TALLY_W = 6
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      start,
    input logic                                      fail_last,
    input logic                                      take,
    input logic                                      look_last,
    input logic         [    ENTRIES-1:0]            entry_valid_q,
    input logic         [    ENTRIES-1:0][ROW_W-1:0] entry_row_q,
    input logic         [    ENTRIES-1:0][ IO_W-1:0] entry_col_q,
    input logic         [    ENTRIES-1:0]            pivot_q,
    input logic         [ SPARE_ROWS-1:0]            must_row_valid_q,
    input logic         [ SPARE_ROWS-1:0][ROW_W-1:0] must_row_q,
    input logic         [ SPARE_COLS-1:0]            must_col_valid_q,
    input logic         [ SPARE_COLS-1:0][ IO_W-1:0] must_col_q,
    input logic         [SPARE_CNT_W-1:0]            rows_left_q,
    input logic         [SPARE_CNT_W-1:0]            cols_left_q,
    input logic         [    TALLY_W-1:0]            pivot_count,
    input logic                                      frozen,
    input logic                                      final_q,
    input logic                                      changed,
    input logic                                      halt_q,
    input logic                                      abort_stop_en,
    input fault_state_t                              state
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
  // Store contents
  // ===========================================================================
  logic duplicate;
  logic in_must_line;
  logic pivots_share;

  always_comb begin
    duplicate    = 1'b0;
    in_must_line = 1'b0;
    pivots_share = 1'b0;
    for (int a = 0; a < ENTRIES; a++) begin
      for (int b = a + 1; b < ENTRIES; b++) begin
        if (entry_valid_q[a] && entry_valid_q[b]) begin
          if (entry_row_q[a] == entry_row_q[b] && entry_col_q[a] == entry_col_q[b]) begin
            duplicate = 1'b1;
          end
          if (pivot_q[a] && pivot_q[b] &&
              (entry_row_q[a] == entry_row_q[b] || entry_col_q[a] == entry_col_q[b])) begin
            pivots_share = 1'b1;
          end
        end
      end
      for (int s = 0; s < SPARE_ROWS; s++) begin
        if (entry_valid_q[a] && must_row_valid_q[s] && entry_row_q[a] == must_row_q[s]) begin
          in_must_line = 1'b1;
        end
      end
      for (int s = 0; s < SPARE_COLS; s++) begin
        if (entry_valid_q[a] && must_col_valid_q[s] && entry_col_q[a] == must_col_q[s]) begin
          in_must_line = 1'b1;
        end
      end
    end
  end

  a_occupancy :
  assert property ($countones(entry_valid_q) <= STORE_DEPTH || frozen);

  a_unique_cells :
  assert property (!duplicate);

  a_no_cell_in_must_line :
  assert property (!in_must_line);

  // ===========================================================================
  // Pivots
  // ===========================================================================
  a_pivot_is_cell :
  assert property ((pivot_q & ~entry_valid_q) == '0);

  a_pivots_apart :
  assert property (!pivots_share);

  logic [TALLY_W-1:0] spares_left;

  assign spares_left = TALLY_W'(rows_left_q) + TALLY_W'(cols_left_q);

  a_pivot_count :
  assert property (pivot_count == TALLY_W'($countones(pivot_q & entry_valid_q)));

  a_early_abort :
  assert property (pivot_count > spares_left |=> state.irreparable);

  // ===========================================================================
  // Spares and must-repair lines
  // ===========================================================================
  a_rows_range :
  assert property (rows_left_q <= SPARE_CNT_W'(SPARE_ROWS));

  a_cols_range :
  assert property (cols_left_q <= SPARE_CNT_W'(SPARE_COLS));

  logic [SPARE_CNT_W-1:0] rows_total;
  logic [SPARE_CNT_W-1:0] cols_total;

  assign rows_total = rows_left_q + SPARE_CNT_W'($countones(must_row_valid_q));
  assign cols_total = cols_left_q + SPARE_CNT_W'($countones(must_col_valid_q));

  a_rows_spent :
  assert property (!start |=> $stable(rows_total));

  a_cols_spent :
  assert property (!start |=> $stable(cols_total));

  a_frozen_store :
  assert property (frozen && !start |=> $stable(
      entry_valid_q
  ) && $stable(
      must_row_valid_q
  ) && $stable(
      must_col_valid_q
  ));

  // ===========================================================================
  // Published state
  // ===========================================================================
  int unsigned  published_count;
  logic         single_wrong;
  fault_state_t payload;

  always_comb begin
    logic mate;

    published_count = 0;
    single_wrong    = 1'b0;
    for (int a = 0; a < STORE_DEPTH; a++) begin
      mate = 1'b0;
      for (int b = 0; b < STORE_DEPTH; b++) begin
        if (b != a && state.cells[b].valid && (state.cells[b].row == state.cells[a].row ||
                                               state.cells[b].col == state.cells[a].col)) begin
          mate = 1'b1;
        end
      end
      if (state.cells[a].valid) begin
        published_count++;
      end
      if (state.cells[a].single != (state.cells[a].valid && !mate)) begin
        single_wrong = 1'b1;
      end
    end

    payload         = state;
    payload.version = '0;
  end

  a_published_occupancy :
  assert property (published_count <= STORE_DEPTH);

  // Every valid cell is published while the store is within its capacity,
  // which checks that the extra entries found their holes.
  int unsigned stored_count;
  assign stored_count = $countones(entry_valid_q);

  a_published_every_cell :
  assert property (stored_count <= STORE_DEPTH |=> published_count == $past(stored_count));

  a_single_flags :
  assert property (!single_wrong);

  a_version_on_change :
  assert property ($changed(payload) |-> state.version == $past(state.version) + 1'b1);

  a_version_only_on_change :
  assert property (state.version != $past(state.version) |-> $changed(payload) || $past(start, 2));

  a_halt_irreparable :
  assert property (!$past(start) |-> halt_q == (state.irreparable && $past(abort_stop_en)));

  // ===========================================================================
  // End of memory
  // ===========================================================================
  logic end_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      end_seen <= 1'b0;
    end else if (fail_last) begin
      end_seen <= 1'b1;
    end
  end

  a_final_after_last :
  assert property (final_q |-> end_seen);

  a_final_from_marker :
  assert property ($rose(final_q) |-> $past(look_last));

  a_final_stable :
  assert property (final_q && !start |-> !changed);

  c_final_taken :
  cover property (take && state.final_state);

endmodule

bind hmb_ra1 hmb_ra1_sva #(
    .ENTRIES(ENTRIES),
    .TALLY_W(TALLY_W)
) u_ra1_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .start           (start),
    .fail_last       (fail_in.last),
    .take            (take),
    .look_last       (look_last),
    .entry_valid_q   (entry_valid_q),
    .entry_row_q     (entry_row_q),
    .entry_col_q     (entry_col_q),
    .pivot_q         (pivot_q),
    .must_row_valid_q(must_row_valid_q),
    .must_row_q      (must_row_q),
    .must_col_valid_q(must_col_valid_q),
    .must_col_q      (must_col_q),
    .rows_left_q     (rows_left_q),
    .cols_left_q     (cols_left_q),
    .pivot_count     (pivot_count),
    .frozen          (frozen),
    .final_q         (final_q),
    .changed         (changed),
    .halt_q          (halt_q),
    .abort_stop_en   (slot.abort_stop_en),
    .state           (state)
);
