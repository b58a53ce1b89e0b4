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
    output logic                busy,
    output logic                found,
    output logic [  STEP_W-1:0] best_steps,
    output logic [CHOICE_W-1:0] best_order
);

  localparam order_rom_t ORDER_ROM = build_order_rom(INDEX);

  // ===========================================================================
  // Ordering state
  // ===========================================================================
  // The ordering stays in place while it is walked, so that a success can
  // keep it as the best one. The line emitter replays it to find the lines.
  logic                           active;
  logic         [    ROUND_W-1:0] round;
  logic         [   CHOICE_W-1:0] order;
  logic         [STORE_DEPTH-1:0] covered;
  logic         [     STEP_W-1:0] used;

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
  logic         [    ROUND_W-1:0] next_round;
  order_entry_t                   first_entry;
  order_entry_t                   next_entry;

  assign pending     = pivot_cells & ~covered;
  assign all_covered = ~|pending;
  assign choose_col  = choice_at(order, used);
  assign pick        = first_one(pending);

  // An ordering that cannot beat this evaluator's best is dropped early. Its
  // rank is higher than the best one's, so a tie would lose anyway.
  assign give_up     = (used == limit) || (found && ((used + 1'b1) >= best_steps));
  assign success     = active && all_covered && (!found || (used < best_steps));
  assign advance     = active && (all_covered || give_up);
  assign take_step   = active && !all_covered && !give_up;

  // ===========================================================================
  // Ordering table lookup
  // ===========================================================================
  // The table is read as a sum of products over the spare codes. Indexed as
  // one array it is inferred as a ROM above the flow's memory limit.
  assign next_round  = round + 1'b1;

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
      active  <= 1'b0;
      round   <= '0;
      order   <= '0;
      covered <= '0;
      used    <= '0;
    end else if (stop) begin
      active <= 1'b0;
    end else if (start) begin
      active  <= first_entry.valid;
      round   <= '0;
      order   <= first_entry.order;
      covered <= '0;
      used    <= '0;
    end else if (advance) begin
      active  <= next_entry.valid && (next_round != '0);
      round   <= next_round;
      order   <= next_entry.order;
      covered <= '0;
      used    <= '0;
    end else if (take_step) begin
      used    <= used + 1'b1;
      covered <= covered | line_cells(pick, choose_col ? col_class : row_class);
    end
  end

  // ===========================================================================
  // Best ordering
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      found      <= 1'b0;
      best_steps <= '0;
      best_order <= '0;
    end else if (start) begin
      found <= 1'b0;
    end else if (success) begin
      found      <= 1'b1;
      best_steps <= used;
      best_order <= order;
    end
  end

  assign busy = active;

endmodule
