// =============================================================================
// hmb_ra2_eval.sv : one RA2 ordering evaluator
// =============================================================================

module hmb_ra2_eval
  import hmb_pkg::*;
  import hmb_ra2_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    input logic clk,
    input logic rst_n,

    // search setup, stable from start to the end of the search
    input logic                                start,
    input logic                                stop,
    input logic [SPARE_CNT_W-1:0]              rows_left,
    input logic [SPARE_CNT_W-1:0]              cols_left,
    input logic [     STEP_W-1:0]              limit,
    input logic [STORE_DEPTH-1:0]              pivot_cells,
    input logic [STORE_DEPTH-1:0][STORE_W-1:0] row_class,
    input logic [STORE_DEPTH-1:0][STORE_W-1:0] col_class,

    // best ordering of this evaluator
    output logic                   busy,
    output logic                   found,
    output logic [     STEP_W-1:0] best_steps,
    output logic [    ROUND_W-1:0] best_round,
    output logic [SPARE_CNT_W-1:0] best_rows,
    output logic [STORE_DEPTH-1:0] best_row_cells,
    output logic [STORE_DEPTH-1:0] best_col_cells
);

  localparam order_rom_t ORDER_ROM = build_order_rom(INDEX);

  // ===========================================================================
  // Ordering state
  // ===========================================================================
  logic                           active;
  logic         [    ROUND_W-1:0] round;
  logic         [   CHOICE_W-1:0] order;
  logic         [STORE_DEPTH-1:0] covered;
  logic         [     STEP_W-1:0] used;
  logic         [SPARE_CNT_W-1:0] rows_used;
  logic         [STORE_DEPTH-1:0] row_cells;
  logic         [STORE_DEPTH-1:0] col_cells;

  // ===========================================================================
  // Step
  // ===========================================================================
  logic         [STORE_DEPTH-1:0] pending;
  logic                           all_covered;
  logic                           give_up;
  logic                           success;
  logic                           advance;
  logic                           take_step;
  logic                           choose_col;
  logic         [STORE_DEPTH-1:0] pick;
  logic         [    STORE_W-1:0] pick_row_class;
  logic         [    STORE_W-1:0] pick_col_class;
  logic         [STORE_DEPTH-1:0] row_hits;
  logic         [STORE_DEPTH-1:0] col_hits;
  logic         [STORE_DEPTH-1:0] same_row;
  logic         [STORE_DEPTH-1:0] same_col;
  logic         [    ROUND_W-1:0] next_round;
  order_entry_t                   first_entry;
  order_entry_t                   next_entry;

  assign pending     = pivot_cells & ~covered;
  assign all_covered = ~|pending;
  assign choose_col  = order[CHOICE_W-1];
  assign pick        = first_one(pending);

  // An ordering that cannot beat this evaluator's best is dropped early. Its
  // rank is higher than the best one's, so a tie would lose anyway.
  assign give_up     = (used == limit) || (found && ((used + 1'b1) >= best_steps));
  assign success     = active && all_covered && (!found || (used < best_steps));
  assign advance     = active && (all_covered || give_up);
  assign take_step   = active && !all_covered && !give_up;

  // classes of the picked cell
  always_comb begin
    for (int unsigned b = 0; b < STORE_W; b++) begin
      for (int unsigned i = 0; i < STORE_DEPTH; i++) begin
        row_hits[i] = pick[i] & row_class[i][b];
        col_hits[i] = pick[i] & col_class[i][b];
      end
      pick_row_class[b] = |row_hits;
      pick_col_class[b] = |col_hits;
    end
  end

  // cells covered by the chosen line
  always_comb begin
    for (int unsigned i = 0; i < STORE_DEPTH; i++) begin
      same_row[i] = (row_class[i] == pick_row_class);
      same_col[i] = (col_class[i] == pick_col_class);
    end
  end

  // ===========================================================================
  // Ordering table lookup
  // ===========================================================================
  // The table is read as a sum of products over the spare codes. Indexed as
  // one array it is inferred as a ROM above the flow's memory limit.
  assign next_round = round + 1'b1;

  always_comb begin
    first_entry = '0;
    next_entry  = '0;
    for (int unsigned r = 0; r < SPARE_CODES; r++) begin
      for (int unsigned c = 0; c < SPARE_CODES; c++) begin
        if ((rows_left == SPARE_CNT_W'(r)) && (cols_left == SPARE_CNT_W'(c))) begin
          first_entry = first_entry | ORDER_ROM[r][c][0];
          next_entry  = next_entry | ORDER_ROM[r][c][next_round];
        end
      end
    end
  end

  // ===========================================================================
  // Ordering registers
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active    <= 1'b0;
      round     <= '0;
      order     <= '0;
      covered   <= '0;
      used      <= '0;
      rows_used <= '0;
      row_cells <= '0;
      col_cells <= '0;
    end else if (stop) begin
      active <= 1'b0;
    end else if (start) begin
      active    <= first_entry.valid;
      round     <= '0;
      order     <= first_entry.order;
      covered   <= '0;
      used      <= '0;
      rows_used <= '0;
      row_cells <= '0;
      col_cells <= '0;
    end else if (advance) begin
      active    <= next_entry.valid && (next_round != '0);
      round     <= next_round;
      order     <= next_entry.order;
      covered   <= '0;
      used      <= '0;
      rows_used <= '0;
      row_cells <= '0;
      col_cells <= '0;
    end else if (take_step) begin
      order <= order << 1;
      used  <= used + 1'b1;
      if (choose_col) begin
        covered   <= covered | same_col;
        col_cells <= col_cells | pick;
      end else begin
        covered   <= covered | same_row;
        row_cells <= row_cells | pick;
        rows_used <= rows_used + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Best ordering
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      found          <= 1'b0;
      best_steps     <= '0;
      best_round     <= '0;
      best_rows      <= '0;
      best_row_cells <= '0;
      best_col_cells <= '0;
    end else if (start) begin
      found <= 1'b0;
    end else if (success) begin
      found          <= 1'b1;
      best_steps     <= used;
      best_round     <= round;
      best_rows      <= rows_used;
      best_row_cells <= row_cells;
      best_col_cells <= col_cells;
    end
  end

  assign busy = active;

endmodule
