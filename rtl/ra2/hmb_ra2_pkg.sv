// =============================================================================
// hmb_ra2_pkg.sv : RA2 sizes, ordering table and bit helpers
// =============================================================================

package hmb_ra2_pkg;
  import hmb_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned NUM_EVAL = 8;
  localparam int unsigned CHOICE_W = SPARE_ROWS + SPARE_COLS;
  localparam int unsigned STEP_W = $clog2(CHOICE_W + 1);
  localparam int unsigned LINE_CNT_W = $clog2(SPARE_ROWS + SPARE_COLS + STORE_DEPTH + 1);
  localparam int unsigned CLASS_LANES = 4;
  localparam int unsigned CLASS_PASSES = STORE_DEPTH / CLASS_LANES;
  localparam int unsigned PASS_W = (CLASS_PASSES > 1) ? $clog2(CLASS_PASSES) : 1;
  localparam int unsigned SINGLE_CNT_W = $clog2(STORE_DEPTH + 1);
  localparam int unsigned SPARE_CODES = 2 ** SPARE_CNT_W;

  // ===========================================================================
  // Ordering table
  // ===========================================================================
  function automatic int unsigned binomial(input int unsigned n, input int unsigned k);
    int unsigned value;
    value = 1;
    for (int unsigned i = 1; i <= k; i++) begin
      value = value * (n - k + i) / i;
    end
    return value;
  endfunction

  localparam int unsigned MAX_ORDERS = binomial(CHOICE_W, SPARE_COLS);
  localparam int unsigned ROUNDS = (MAX_ORDERS + NUM_EVAL - 1) / NUM_EVAL;
  localparam int unsigned ROUND_W = (ROUNDS > 1) ? $clog2(ROUNDS) : 1;
  localparam int unsigned ROUND_CODES = 2 ** ROUND_W;

  // An entry holds one ordering left-aligned, with the first choice in the
  // top bit (0 = spare row, 1 = spare column).
  typedef struct packed {
    logic                valid;
    logic [CHOICE_W-1:0] order;
  } order_entry_t;

  typedef order_entry_t [SPARE_CODES-1:0][SPARE_CODES-1:0][ROUND_CODES-1:0] order_rom_t;

  // Orderings of r rows and c columns in ascending binary order, rank k going
  // to evaluator k mod NUM_EVAL in round k / NUM_EVAL.
  function automatic order_rom_t build_order_rom(input int unsigned eval_index);
    order_rom_t  rom;
    int unsigned lane;
    int unsigned round;
    int unsigned ones;
    for (int unsigned r = 0; r < SPARE_CODES; r++) begin
      for (int unsigned c = 0; c < SPARE_CODES; c++) begin
        for (int unsigned k = 0; k < ROUND_CODES; k++) begin
          rom[r][c][k] = '0;
        end
      end
    end
    for (int unsigned r = 0; r <= SPARE_ROWS; r++) begin
      for (int unsigned c = 0; c <= SPARE_COLS; c++) begin
        lane  = 0;
        round = 0;
        for (int unsigned v = 0; v < (2 ** (r + c)); v++) begin
          ones = 0;
          for (int unsigned b = 0; b < CHOICE_W; b++) begin
            ones = ones + ((v >> b) & 1);
          end
          if (ones == c) begin
            if (lane == eval_index) begin
              rom[r][c][round].valid = 1'b1;
              rom[r][c][round].order = CHOICE_W'(v << (CHOICE_W - r - c));
            end
            lane = lane + 1;
            if (lane == NUM_EVAL) begin
              lane  = 0;
              round = round + 1;
            end
          end
        end
      end
    end
    return rom;
  endfunction

  // ===========================================================================
  // Result handed to the write-back
  // ===========================================================================
  typedef struct packed {
    logic [COLLAR_W-1:0]              mem;
    logic                             write;
    mem_status_e                      status;
    logic [LINE_CNT_W-1:0]            row_count;
    logic [LINE_CNT_W-1:0]            col_count;
    logic [SPARE_ROWS-1:0][ROW_W-1:0] row;
    logic [SPARE_COLS-1:0][IO_W-1:0]  col;
  } ra2_job_t;

  // ===========================================================================
  // Store-wide bit helpers
  // ===========================================================================
  // Log-depth prefix OR, so the priority encoders stay shallow.
  function automatic logic [STORE_DEPTH-1:0] first_one(input logic [STORE_DEPTH-1:0] vec);
    logic [STORE_DEPTH-1:0] below;
    below = vec << 1;
    for (int unsigned d = 1; d < STORE_DEPTH; d = d * 2) begin
      below = below | (below << d);
    end
    return vec & ~below;
  endfunction

  function automatic logic [STORE_W-1:0] index_of(input logic [STORE_DEPTH-1:0] onehot);
    logic [STORE_DEPTH-1:0] hits;
    logic [    STORE_W-1:0] index;
    for (int unsigned b = 0; b < STORE_W; b++) begin
      for (int unsigned i = 0; i < STORE_DEPTH; i++) begin
        hits[i] = onehot[i] & 1'(i >> b);
      end
      index[b] = |hits;
    end
    return index;
  endfunction

  function automatic logic [SINGLE_CNT_W-1:0] count_ones(input logic [STORE_DEPTH-1:0] vec);
    logic [STORE_DEPTH-1:0][SINGLE_CNT_W-1:0] sum;
    for (int unsigned i = 0; i < STORE_DEPTH; i++) begin
      sum[i] = SINGLE_CNT_W'(vec[i]);
    end
    for (int unsigned d = 1; d < STORE_DEPTH; d = d * 2) begin
      for (int unsigned i = 0; i + d < STORE_DEPTH; i = i + 2 * d) begin
        sum[i] = sum[i] + sum[i+d];
      end
    end
    return sum[0];
  endfunction

  // cells on the line of a one-hot pick
  function automatic logic [STORE_DEPTH-1:0] line_cells(
      input logic [STORE_DEPTH-1:0] pick, input logic [STORE_DEPTH-1:0][STORE_W-1:0] line_class);
    logic [STORE_DEPTH-1:0] hits;
    logic [    STORE_W-1:0] pick_class;
    logic [STORE_DEPTH-1:0] same;
    for (int unsigned b = 0; b < STORE_W; b++) begin
      for (int unsigned i = 0; i < STORE_DEPTH; i++) begin
        hits[i] = pick[i] & line_class[i][b];
      end
      pick_class[b] = |hits;
    end
    for (int unsigned i = 0; i < STORE_DEPTH; i++) begin
      same[i] = (line_class[i] == pick_class);
    end
    return same;
  endfunction

  // ===========================================================================
  // Ordering helpers
  // ===========================================================================
  // choice taken at one step of a left-aligned ordering
  function automatic logic choice_at(input logic [CHOICE_W-1:0] order,
                                     input logic [STEP_W-1:0] step);
    logic choice;
    choice = 1'b0;
    for (int unsigned s = 0; s < CHOICE_W; s++) begin
      if (step == STEP_W'(s)) begin
        choice = order[CHOICE_W-1-s];
      end
    end
    return choice;
  endfunction

endpackage
