// =============================================================================
// hmb_ra2.sv : shared exhaustive repair solver
// =============================================================================

module hmb_ra2
  import hmb_pkg::*;
  import hmb_build_pkg::*;
  import hmb_ra2_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hmb_slot_if.ra2     slot,
    hmb_fault_if.ra2    fault,
    hmb_report_if.ra2   report,
    hmb_rrf_if.req_port rrf
);

  localparam int unsigned SLOT_IDX_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam int unsigned STATE_W = $bits(fault_state_t);

  // ===========================================================================
  // Stored address widths
  // ===========================================================================
  // A failing row is below its memory's rows and an IO below its width, so
  // the job keeps only the row_bits and io_bits of the widest memory of the
  // build. The upper bits of a taken state are checked to be zero.
  function automatic int unsigned widest_bits(input bit io);
    int unsigned bits;
    int unsigned width;
    bits = 1;
    for (int unsigned c = 0; c < NUM_COLLARS; c++) begin
      width = io ? int'(desc_of(COLLAR_W'(c)).io_bits) : int'(desc_of(COLLAR_W'(c)).row_bits);
      if (width > bits) begin
        bits = width;
      end
    end
    return bits;
  endfunction

  localparam int unsigned KEEP_ROW_W = widest_bits(1'b0);
  localparam int unsigned KEEP_IO_W = widest_bits(1'b1);

  typedef struct packed {
    logic                  valid;
    logic                  single;
    logic [KEEP_ROW_W-1:0] row;
    logic [KEEP_IO_W-1:0]  col;
  } job_cell_t;

  typedef enum logic [2:0] {
    SOLVE_IDLE   = 3'd0,
    SOLVE_PREP   = 3'd1,
    SOLVE_SEARCH = 3'd2,
    SOLVE_MERGE  = 3'd3,
    SOLVE_EMIT   = 3'd4,
    SOLVE_HAND   = 3'd5
  } solve_state_e;

  solve_state_e                 solve_state;
  logic                         solve_free;

  // ===========================================================================
  // Slot tracking
  // ===========================================================================
  logic         [NUM_SLOTS-1:0] slot_active;
  logic         [    VER_W-1:0] taken_version [NUM_SLOTS];
  run_mode_e                    slot_mode     [NUM_SLOTS];
  logic         [ COLLAR_W-1:0] slot_mem      [NUM_SLOTS];
  logic         [NUM_SLOTS-1:0] version_new;
  logic         [NUM_SLOTS-1:0] request;
  logic         [NUM_SLOTS-1:0] request_q;
  logic         [NUM_SLOTS-1:0] grant;
  logic         [NUM_SLOTS-1:0] state_final;
  logic         [NUM_SLOTS-1:0] start_vec;
  logic         [NUM_SLOTS-1:0] take_vec;
  logic         [NUM_SLOTS-1:0] released_vec;
  logic                         take_en;
  logic         [  STATE_W-1:0] granted_bits;
  // The memory ID in the state is not used here, the one from the slot start
  // is. The bound checker compares the two.
  /* verilator lint_off UNUSEDSIGNAL */
  fault_state_t                 granted_state;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      start_vec[s]   = slot.start[s];
      state_final[s] = fault.state[s].final_state;
      version_new[s] = fault.state[s].version != taken_version[s];
      request[s]     = slot_active[s] && version_new[s];
    end
  end

  // The round robin serves the requests of the cycle before, so that take
  // leaves from flops and no path runs from the fault state to take. A slot
  // taken in that cycle holds the version it published then, and a newer one
  // requests in the next cycle. The state copied is the one of the take cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_q <= '0;
    end else begin
      request_q <= (start_vec | slot_active) & ~take_vec & version_new;
    end
  end

  assign take_en = solve_free && (|request_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_active <= '0;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        taken_version[s] <= '0;
        slot_mode[s]     <= MODE_TEST;
        slot_mem[s]      <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (start_vec[s]) begin
          slot_active[s] <= 1'b1;
          slot_mode[s]   <= slot.mode[s];
          slot_mem[s]    <= slot.mem[s];
        end else if (released_vec[s]) begin
          slot_active[s] <= 1'b0;
        end
        if (take_vec[s]) begin
          taken_version[s] <= granted_state.version;
        end
      end
    end
  end

  assign take_vec     = take_en ? grant : '0;
  assign released_vec = take_vec & state_final;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      fault.take[s]    = take_vec[s];
      slot.released[s] = released_vec[s];
    end
  end

  // ===========================================================================
  // Round robin
  // ===========================================================================
  logic [SLOT_IDX_W-1:0] last_slot;
  logic [ NUM_SLOTS-1:0] after_last;
  logic [ NUM_SLOTS-1:0] request_after;
  logic [ NUM_SLOTS-1:0] grant_after;
  logic [ NUM_SLOTS-1:0] grant_any;
  logic [SLOT_IDX_W-1:0] grant_index;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      after_last[s] = (SLOT_IDX_W'(s) > last_slot);
    end
    request_after = request_q & after_last;
    grant_after   = request_after & ~(request_after - 1'b1);
    grant_any     = request_q & ~(request_q - 1'b1);
    grant         = (|request_after) ? grant_after : grant_any;
    grant_index   = '0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (grant[s]) begin
        grant_index = SLOT_IDX_W'(s);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_slot <= SLOT_IDX_W'(NUM_SLOTS - 1);
    end else if (take_en) begin
      last_slot <= grant_index;
    end
  end

  // ===========================================================================
  // State copy
  // ===========================================================================
  run_mode_e                                   granted_mode;
  logic      [   COLLAR_W-1:0]                 granted_mem;

  job_cell_t [STORE_DEPTH-1:0]                 job_cells;
  logic                                        job_irreparable;
  logic      [SPARE_CNT_W-1:0]                 job_rows_left;
  logic      [SPARE_CNT_W-1:0]                 job_cols_left;
  logic      [ SPARE_ROWS-1:0]                 job_must_row_valid;
  logic      [ SPARE_ROWS-1:0][KEEP_ROW_W-1:0] job_must_row;
  logic      [ SPARE_COLS-1:0]                 job_must_col_valid;
  logic      [ SPARE_COLS-1:0][ KEEP_IO_W-1:0] job_must_col;
  logic                                        job_final;
  logic      [  NUM_SLOTS-1:0]                 job_slot;
  logic                                        stale;
  logic                                        job_repair;
  logic      [   COLLAR_W-1:0]                 job_mem;

  // one-hot select of the granted slot
  always_comb begin
    granted_bits = '0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      granted_bits = granted_bits | (STATE_W'(fault.state[s]) & {STATE_W{grant[s]}});
    end
    granted_state = fault_state_t'(granted_bits);
    granted_mode  = slot_mode[grant_index];
    granted_mem   = slot_mem[grant_index];
  end

  always_ff @(posedge clk) begin
    if (take_en) begin
      for (int unsigned i = 0; i < STORE_DEPTH; i++) begin
        job_cells[i].valid  <= granted_state.cells[i].valid;
        job_cells[i].single <= granted_state.cells[i].single;
        job_cells[i].row    <= granted_state.cells[i].row[KEEP_ROW_W-1:0];
        job_cells[i].col    <= granted_state.cells[i].col[KEEP_IO_W-1:0];
      end
      for (int unsigned i = 0; i < SPARE_ROWS; i++) begin
        job_must_row[i] <= granted_state.must_row[i][KEEP_ROW_W-1:0];
      end
      for (int unsigned i = 0; i < SPARE_COLS; i++) begin
        job_must_col[i] <= granted_state.must_col[i][KEEP_IO_W-1:0];
      end
      job_irreparable    <= granted_state.irreparable;
      job_rows_left      <= granted_state.rows_left;
      job_cols_left      <= granted_state.cols_left;
      job_must_row_valid <= granted_state.must_row_valid;
      job_must_col_valid <= granted_state.must_col_valid;
      job_mem            <= granted_mem;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_final  <= 1'b0;
      job_slot   <= '0;
      job_repair <= 1'b0;
    end else if (take_en) begin
      job_final  <= granted_state.final_state;
      job_slot   <= grant;
      job_repair <= (granted_mode == MODE_REPAIR) || (granted_mode == MODE_RETEST);
    end
  end

  // A state that is not final is never reported, so its search is dropped as
  // soon as the slot publishes a newer one and the solver moves on.
  assign stale = !job_final && (|(job_slot & request));

  // ===========================================================================
  // Cell classes
  // ===========================================================================
  // The class of a cell is the store index of the first valid cell on the same
  // row (or IO), so two cells share a line when their classes are equal. Only
  // four cells are classed per cycle because the comparators dominate the area.
  logic [STORE_DEPTH-1:0]                 cell_valid;
  logic [STORE_DEPTH-1:0]                 cell_single;
  logic [STORE_DEPTH-1:0]                 pivot_cells;
  logic [STORE_DEPTH-1:0]                 single_cells;
  logic [     PASS_W-1:0]                 pass;
  logic [CLASS_LANES-1:0][KEEP_ROW_W-1:0] lane_row;
  logic [CLASS_LANES-1:0][ KEEP_IO_W-1:0] lane_col;
  logic [CLASS_LANES-1:0][   STORE_W-1:0] lane_row_class;
  logic [CLASS_LANES-1:0][   STORE_W-1:0] lane_col_class;
  logic [STORE_DEPTH-1:0][   STORE_W-1:0] row_class;
  logic [STORE_DEPTH-1:0][   STORE_W-1:0] col_class;

  always_comb begin
    for (int unsigned i = 0; i < STORE_DEPTH; i++) begin
      cell_valid[i]  = job_cells[i].valid;
      cell_single[i] = job_cells[i].single;
    end
  end

  assign pivot_cells  = cell_valid & ~cell_single;
  assign single_cells = cell_valid & cell_single;

  always_comb begin
    logic [STORE_DEPTH-1:0] row_match;
    logic [STORE_DEPTH-1:0] col_match;
    for (int unsigned l = 0; l < CLASS_LANES; l++) begin
      lane_row[l] = '0;
      lane_col[l] = '0;
      for (int unsigned p = 0; p < CLASS_PASSES; p++) begin
        if (pass == PASS_W'(p)) begin
          lane_row[l] = job_cells[p*CLASS_LANES+l].row;
          lane_col[l] = job_cells[p*CLASS_LANES+l].col;
        end
      end
      for (int unsigned i = 0; i < STORE_DEPTH; i++) begin
        row_match[i] = cell_valid[i] && (job_cells[i].row == lane_row[l]);
        col_match[i] = cell_valid[i] && (job_cells[i].col == lane_col[l]);
      end
      lane_row_class[l] = index_of(first_one(row_match));
      lane_col_class[l] = index_of(first_one(col_match));
    end
  end

  always_ff @(posedge clk) begin
    if (solve_state == SOLVE_PREP) begin
      for (int unsigned p = 0; p < CLASS_PASSES; p++) begin
        if (pass == PASS_W'(p)) begin
          for (int unsigned l = 0; l < CLASS_LANES; l++) begin
            row_class[p*CLASS_LANES+l] <= lane_row_class[l];
            col_class[p*CLASS_LANES+l] <= lane_col_class[l];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Search setup
  // ===========================================================================
  logic [SINGLE_CNT_W-1:0] single_count;
  logic [SINGLE_CNT_W-1:0] choices;
  logic                    singles_fit;
  logic                    need_search;
  logic [      STEP_W-1:0] search_limit;
  logic                    search_start;
  logic                    search_stop;
  logic                    searched;
  logic                    last_pass;
  logic                    prep_done;

  assign choices      = SINGLE_CNT_W'(job_rows_left) + SINGLE_CNT_W'(job_cols_left);
  assign singles_fit  = (single_count <= choices);
  assign need_search  = job_repair && !job_irreparable && singles_fit && (|pivot_cells);
  assign last_pass    = (pass == PASS_W'(CLASS_PASSES - 1));

  // Without a search the classes are not needed, so the stage ends as soon as
  // the single cells are counted.
  assign prep_done    = last_pass || ((pass != '0) && !need_search);

  // The evaluators load their first ordering on the edge that writes the last
  // classes, so the first step runs in the first search cycle.
  assign search_start = (solve_state == SOLVE_PREP) && last_pass && need_search && !stale;
  assign search_stop  = (solve_state == SOLVE_SEARCH) && stale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass         <= '0;
      single_count <= '0;
      search_limit <= '0;
      searched     <= 1'b0;
    end else begin
      if (solve_state == SOLVE_PREP) begin
        pass <= pass + 1'b1;
        if (pass == '0) begin
          single_count <= count_ones(single_cells);
        end
        if (prep_done) begin
          search_limit <= STEP_W'(choices - single_count);
          searched     <= need_search;
        end
      end else begin
        pass <= '0;
      end
    end
  end

  // ===========================================================================
  // Evaluators
  // ===========================================================================
  logic [NUM_EVAL-1:0]               eval_busy;
  logic [NUM_EVAL-1:0]               eval_found;
  logic [NUM_EVAL-1:0][  STEP_W-1:0] eval_steps;
  logic [NUM_EVAL-1:0][CHOICE_W-1:0] eval_order;

  for (genvar e = 0; e < NUM_EVAL; e++) begin : g_eval
    hmb_ra2_eval #(
        .INDEX(e)
    ) u_eval (
        .clk        (clk),
        .rst_n      (rst_n),
        .start      (search_start),
        .stop       (search_stop),
        .rows_left  (job_rows_left),
        .cols_left  (job_cols_left),
        .limit      (search_limit),
        .pivot_cells(pivot_cells),
        .row_class  (row_class),
        .col_class  (col_class),
        .busy       (eval_busy[e]),
        .found      (eval_found[e]),
        .best_steps (eval_steps[e]),
        .best_order (eval_order[e])
    );
  end

  // ===========================================================================
  // Merge
  // ===========================================================================
  // The winner has the fewest spares, then the lowest rank. Ranks follow the
  // binary value of the orderings, and no two evaluators hold the same
  // ordering, so one compare per pair of evaluators decides both ways.
  localparam int unsigned KEY_W = STEP_W + CHOICE_W;

  logic [NUM_EVAL-1:0]               winner;
  logic                              any_found;
  logic [NUM_EVAL-1:0][   KEY_W-1:0] eval_key;
  logic [NUM_EVAL-1:0][NUM_EVAL-1:0] key_below;
  logic [CHOICE_W-1:0]               win_order;

  always_comb begin
    logic [NUM_EVAL-1:0] order_bit;
    for (int unsigned e = 0; e < NUM_EVAL; e++) begin
      eval_key[e] = {eval_steps[e], eval_order[e]};
    end
    key_below = '0;
    for (int unsigned e = 0; e < NUM_EVAL; e++) begin
      for (int unsigned f = e + 1; f < NUM_EVAL; f++) begin
        key_below[e][f] = (eval_key[e] < eval_key[f]);
        key_below[f][e] = !key_below[e][f];
      end
    end
    for (int unsigned e = 0; e < NUM_EVAL; e++) begin
      winner[e] = eval_found[e];
      for (int unsigned f = 0; f < NUM_EVAL; f++) begin
        if ((f != e) && eval_found[f] && key_below[f][e]) begin
          winner[e] = 1'b0;
        end
      end
    end
    any_found = |eval_found;
    for (int unsigned b = 0; b < CHOICE_W; b++) begin
      for (int unsigned e = 0; e < NUM_EVAL; e++) begin
        order_bit[e] = winner[e] & eval_order[e][b];
      end
      win_order[b] = |order_bit;
    end
  end

  // ===========================================================================
  // Verdict
  // ===========================================================================
  logic        any_fault;
  logic        solvable;
  mem_status_e verdict;

  assign any_fault = (|cell_valid) || (|job_must_row_valid) || (|job_must_col_valid) ||
                     job_irreparable;
  assign solvable = !job_irreparable && singles_fit && (!searched || any_found);

  always_comb begin
    if (!any_fault) begin
      verdict = ST_PASS;
    end else if (!job_repair) begin
      verdict = ST_FAIL;
    end else if (!solvable) begin
      verdict = ST_IRREPARABLE;
    end else begin
      verdict = ST_REPAIRED;
    end
  end

  // ===========================================================================
  // Line emission
  // ===========================================================================
  // The winning ordering is replayed step by step, so the searched lines go
  // out in the order they were chosen, which is store order of the picked
  // cells. The single cells follow in store order and take the row choices
  // left over before any column.
  logic     [STORE_DEPTH-1:0]            emit_covered;
  logic     [   CHOICE_W-1:0]            emit_order;
  logic     [STORE_DEPTH-1:0]            emit_pending;
  logic     [STORE_DEPTH-1:0]            emit_single;
  logic     [SPARE_CNT_W-1:0]            emit_rows_left;
  logic     [STORE_DEPTH-1:0]            emit_pick;
  logic                                  emit_from_search;
  logic                                  emit_col;
  logic                                  emit_done;
  logic     [      ROW_W-1:0]            emit_row;
  logic     [       IO_W-1:0]            emit_io;
  ra2_job_t                              result;
  logic     [ LINE_CNT_W-1:0]            must_rows;
  logic     [ LINE_CNT_W-1:0]            must_cols;
  logic     [ SPARE_ROWS-1:0][ROW_W-1:0] must_row_list;
  logic     [ SPARE_COLS-1:0][ IO_W-1:0] must_col_list;

  assign emit_pending = pivot_cells & ~emit_covered;
  assign emit_from_search = |emit_pending;
  assign emit_pick = first_one(emit_from_search ? emit_pending : emit_single);
  assign emit_col = emit_from_search ? emit_order[CHOICE_W-1] : (emit_rows_left == '0);
  assign emit_done = !emit_from_search && !(|emit_single);

  always_comb begin
    logic [STORE_DEPTH-1:0] row_bit;
    logic [STORE_DEPTH-1:0] io_bit;
    emit_row = '0;
    emit_io  = '0;
    for (int unsigned b = 0; b < KEEP_ROW_W; b++) begin
      for (int unsigned i = 0; i < STORE_DEPTH; i++) begin
        row_bit[i] = emit_pick[i] & job_cells[i].row[b];
      end
      emit_row[b] = |row_bit;
    end
    for (int unsigned b = 0; b < KEEP_IO_W; b++) begin
      for (int unsigned i = 0; i < STORE_DEPTH; i++) begin
        io_bit[i] = emit_pick[i] & job_cells[i].col[b];
      end
      emit_io[b] = |io_bit;
    end
  end

  // must lines packed to the front of the lists
  always_comb begin
    must_rows     = '0;
    must_cols     = '0;
    must_row_list = '0;
    must_col_list = '0;
    for (int unsigned i = 0; i < SPARE_ROWS; i++) begin
      if (job_must_row_valid[i]) begin
        must_row_list[must_rows[SPARE_W-1:0]] = ROW_W'(job_must_row[i]);
        must_rows                             = must_rows + 1'b1;
      end
    end
    for (int unsigned i = 0; i < SPARE_COLS; i++) begin
      if (job_must_col_valid[i]) begin
        must_col_list[must_cols[SPARE_W-1:0]] = IO_W'(job_must_col[i]);
        must_cols                             = must_cols + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (solve_state == SOLVE_MERGE) begin
      emit_covered     <= searched ? '0 : '1;
      emit_order       <= win_order;
      emit_single      <= single_cells;
      emit_rows_left   <= job_rows_left;
      result.mem       <= job_mem;
      result.write     <= (verdict == ST_REPAIRED);
      result.status    <= verdict;
      result.row_count <= must_rows;
      result.col_count <= must_cols;
      result.row       <= must_row_list;
      result.col       <= must_col_list;
    end else if (solve_state == SOLVE_EMIT && !emit_done) begin
      if (emit_from_search) begin
        emit_covered <= emit_covered | line_cells(emit_pick, emit_col ? col_class : row_class);
        emit_order   <= emit_order << 1;
      end else begin
        emit_single <= emit_single & ~emit_pick;
      end
      if (emit_col) begin
        if (result.col_count < LINE_CNT_W'(SPARE_COLS)) begin
          result.col[result.col_count[SPARE_W-1:0]] <= emit_io;
        end
        result.col_count <= result.col_count + 1'b1;
      end else begin
        if (result.row_count < LINE_CNT_W'(SPARE_ROWS)) begin
          result.row[result.row_count[SPARE_W-1:0]] <= emit_row;
        end
        result.row_count <= result.row_count + 1'b1;
        emit_rows_left   <= emit_rows_left - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Solver control
  // ===========================================================================
  logic result_valid;
  logic result_ready;

  assign result_valid = (solve_state == SOLVE_HAND);

  // The next state is copied in the cycle the current job leaves the copy,
  // because the result is already held in its own registers.
  assign solve_free = (solve_state == SOLVE_IDLE) ||
                      ((solve_state == SOLVE_MERGE) && !job_final) ||
                      ((solve_state == SOLVE_HAND) && result_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      solve_state <= SOLVE_IDLE;
    end else begin
      case (solve_state)
        SOLVE_IDLE: begin
          if (take_en) begin
            solve_state <= SOLVE_PREP;
          end
        end
        SOLVE_PREP: begin
          if (stale) begin
            solve_state <= SOLVE_IDLE;
          end else if (prep_done) begin
            solve_state <= need_search ? SOLVE_SEARCH : SOLVE_MERGE;
          end
        end
        SOLVE_SEARCH: begin
          if (stale) begin
            solve_state <= SOLVE_IDLE;
          end else if (!(|eval_busy)) begin
            solve_state <= SOLVE_MERGE;
          end
        end
        SOLVE_MERGE: begin
          if (!job_final) begin
            solve_state <= take_en ? SOLVE_PREP : SOLVE_IDLE;
          end else if (verdict == ST_REPAIRED) begin
            solve_state <= SOLVE_EMIT;
          end else begin
            solve_state <= SOLVE_HAND;
          end
        end
        SOLVE_EMIT: begin
          if (emit_done) begin
            solve_state <= SOLVE_HAND;
          end
        end
        SOLVE_HAND: begin
          if (result_ready) begin
            solve_state <= take_en ? SOLVE_PREP : SOLVE_IDLE;
          end
        end
        default: begin
          solve_state <= SOLVE_IDLE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Write-back and report
  // ===========================================================================
  hmb_ra2_wb u_wb (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_valid(result_valid),
      .job      (result),
      .job_ready(result_ready),
      .report   (report),
      .rrf      (rrf)
  );

endmodule
