// =============================================================================
// hmb_ra2_sva.sv : RA2 handshake and repair invariants
// =============================================================================

module hmb_ra2_sva
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter int unsigned KEEP_ROW_W = ROW_W,
    parameter int unsigned KEEP_IO_W  = IO_W
) (
    input logic clk,
    input logic rst_n,

    // slots and state hand-over
    input logic      [  NUM_SLOTS-1:0]            start,
    input run_mode_e                              slot_mode           [NUM_SLOTS],
    input logic      [   COLLAR_W-1:0]            slot_mem            [NUM_SLOTS],
    input logic      [  NUM_SLOTS-1:0]            request,
    input logic      [  NUM_SLOTS-1:0]            take,
    input logic      [  NUM_SLOTS-1:0]            released,
    input logic      [  NUM_SLOTS-1:0]            state_final,
    input logic                                   take_en,
    input logic      [   COLLAR_W-1:0]            state_mem,
    input logic      [SPARE_CNT_W-1:0]            state_rows_left,
    input logic      [SPARE_CNT_W-1:0]            state_cols_left,
    input cell_t     [STORE_DEPTH-1:0]            state_cells,
    input logic      [ SPARE_ROWS-1:0]            state_must_row_valid,
    input logic      [ SPARE_ROWS-1:0][ROW_W-1:0] state_must_row,
    input logic      [ SPARE_COLS-1:0]            state_must_col_valid,
    input logic      [ SPARE_COLS-1:0][ IO_W-1:0] state_must_col,

    // report and abort
    input logic                report_valid,
    input logic [COLLAR_W-1:0] report_mem,
    input logic                abort,

    // repair register file port
    input logic                     rrf_req,
    input logic                     rrf_we,
    input logic      [COLLAR_W-1:0] rrf_addr,
    input rrf_word_t                rrf_wdata,
    input logic                     rrf_gnt,
    input logic                     rrf_rvalid,
    input rrf_word_t                rrf_rdata
);

  // The checks wait for the first reset. An initial block gives the flag its
  // start value, because a random power-up 1 would enable them before it.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= reset_seen | ~rst_n;

  // ===========================================================================
  // Reference state
  // ===========================================================================
  logic      [  NUM_SLOTS-1:0] slot_started;
  logic      [MAX_COLLARS-1:0] released_mem;
  run_mode_e                   mem_mode     [MAX_COLLARS];
  rrf_word_t                   read_word;
  logic                        read_seen;
  logic      [   COLLAR_W-1:0] read_addr;
  logic      [   COLLAR_W-1:0] take_mem;
  logic      [SPARE_CNT_W-1:0] write_rows;
  logic      [SPARE_CNT_W-1:0] write_cols;
  logic                        abort_q;

  assign write_rows = desc_of(rrf_addr).spare_rows;
  assign write_cols = desc_of(rrf_addr).spare_cols;

  always_comb begin
    take_mem = '0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (take[s]) begin
        take_mem = slot_mem[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_started <= '0;
      released_mem <= '0;
      read_seen    <= 1'b0;
      read_addr    <= '0;
      abort_q      <= 1'b0;
      for (int unsigned m = 0; m < MAX_COLLARS; m++) begin
        mem_mode[m] <= MODE_TEST;
      end
    end else begin
      abort_q <= abort;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (start[s]) begin
          slot_started[s] <= 1'b1;
        end
        if (released[s]) begin
          mem_mode[slot_mem[s]] <= slot_mode[s];
        end
      end
      for (int unsigned m = 0; m < MAX_COLLARS; m++) begin
        for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
          if (released[s] && (slot_mem[s] == COLLAR_W'(m))) begin
            released_mem[m] <= 1'b1;
          end
        end
        if (report_valid && (report_mem == COLLAR_W'(m))) begin
          released_mem[m] <= 1'b0;
        end
      end
      if (rrf_rvalid) begin
        read_seen <= 1'b1;
        read_addr <= rrf_addr;
      end else if (rrf_req && rrf_we && rrf_gnt) begin
        read_seen <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rrf_rvalid) begin
      read_word <= rrf_rdata;
    end
  end

  // ===========================================================================
  // State hand-over
  // ===========================================================================
  a_take_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(take));

  a_take_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (take & ~request) == '0);

  a_take_copies :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (take != '0) == take_en);

  a_take_started :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (take & ~slot_started) == '0);

  a_release_final :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) released == (take & state_final));

  a_spares_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    take_en |-> (state_rows_left <= SPARE_CNT_W'(SPARE_ROWS)) &&
                (state_cols_left <= SPARE_CNT_W'(SPARE_COLS)));

  a_state_mem :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (take != '0) |-> (state_mem == take_mem));

  // The job keeps only the address bits of the widest memory of the build.
  for (genvar i = 0; i < STORE_DEPTH; i++) begin : g_cell
    a_cell_in_width :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      take_en && state_cells[i].valid |->
        (32'(state_cells[i].row) < (32'd1 << KEEP_ROW_W)) && (32'(state_cells[i].col) < (32'd1 << KEEP_IO_W)));
  end

  for (genvar i = 0; i < SPARE_ROWS; i++) begin : g_must_row
    a_must_row_in_width :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      take_en && state_must_row_valid[i] |-> (32'(state_must_row[i]) < (32'd1 << KEEP_ROW_W)));
  end

  for (genvar i = 0; i < SPARE_COLS; i++) begin : g_must_col
    a_must_col_in_width :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      take_en && state_must_col_valid[i] |-> (32'(state_must_col[i]) < (32'd1 << KEEP_IO_W)));
  end

  // ===========================================================================
  // Report
  // ===========================================================================
  a_report_after_release :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) report_valid |-> released_mem[report_mem]);

  // ===========================================================================
  // Repair register file
  // ===========================================================================
  // A write still waiting for its grant is dropped once the abort is seen.
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rrf_req && !rrf_gnt && !(rrf_we && abort) |=> rrf_req && $stable(
      rrf_we
  ) && $stable(
      rrf_addr
  ) && (!rrf_we || $stable(
      rrf_wdata
  )));

  // no write grant after the first cycle of the abort
  a_abort_no_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    abort && abort_q |-> !(rrf_req && rrf_we && rrf_gnt));

  a_write_repair_mode :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rrf_req && rrf_we |-> (mem_mode[rrf_addr] == MODE_REPAIR) ||
                          (mem_mode[rrf_addr] == MODE_RETEST));

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rrf_req && rrf_we |-> read_seen && (read_addr == rrf_addr));

  for (genvar i = 0; i < SPARE_ROWS; i++) begin : g_row
    a_keep_valid_row :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rrf_req && rrf_we && read_word.row[i].valid |-> rrf_wdata.row[i] == read_word.row[i]);

    a_new_row_fresh :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rrf_req && rrf_we && !read_word.row[i].valid && rrf_wdata.row[i].valid |->
        rrf_wdata.row[i].fresh && !rrf_wdata.row[i].fused &&
        (SPARE_CNT_W'(i) < write_rows));

    // valid row spares above this one, within the descriptor
    logic row_valid_above;

    always_comb begin
      row_valid_above = 1'b0;
      for (int unsigned j = i + 1; j < SPARE_ROWS; j++) begin
        row_valid_above = row_valid_above || (read_word.row[j].valid &&
                                              (SPARE_CNT_W'(j) < write_rows));
      end
    end

    a_new_row_above_valid :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rrf_req && rrf_we && !read_word.row[i].valid && rrf_wdata.row[i].valid |->
        !row_valid_above);

    if (i > 0) begin : g_packed
      a_new_row_packed :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rrf_req && rrf_we && !read_word.row[i].valid && rrf_wdata.row[i].valid |->
          rrf_wdata.row[i-1].valid);
    end
  end

  for (genvar i = 0; i < SPARE_COLS; i++) begin : g_col
    a_keep_valid_col :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rrf_req && rrf_we && read_word.col[i].valid |-> rrf_wdata.col[i] == read_word.col[i]);

    a_new_col_fresh :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rrf_req && rrf_we && !read_word.col[i].valid && rrf_wdata.col[i].valid |->
        rrf_wdata.col[i].fresh && !rrf_wdata.col[i].fused &&
        (SPARE_CNT_W'(i) < write_cols));

    // valid column spares above this one, within the descriptor
    logic col_valid_above;

    always_comb begin
      col_valid_above = 1'b0;
      for (int unsigned j = i + 1; j < SPARE_COLS; j++) begin
        col_valid_above = col_valid_above || (read_word.col[j].valid &&
                                              (SPARE_CNT_W'(j) < write_cols));
      end
    end

    a_new_col_above_valid :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rrf_req && rrf_we && !read_word.col[i].valid && rrf_wdata.col[i].valid |->
        !col_valid_above);

    if (i > 0) begin : g_packed
      a_new_col_packed :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rrf_req && rrf_we && !read_word.col[i].valid && rrf_wdata.col[i].valid |->
          rrf_wdata.col[i-1].valid);
    end
  end

endmodule

bind hmb_ra2 hmb_ra2_sva #(
    .KEEP_ROW_W(KEEP_ROW_W),
    .KEEP_IO_W (KEEP_IO_W)
) u_ra2_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .start               (start_vec),
    .slot_mode           (slot_mode),
    .slot_mem            (slot_mem),
    .request             (request),
    .take                (take_vec),
    .released            (released_vec),
    .state_final         (state_final),
    .take_en             (take_en),
    .state_mem           (granted_state.mem),
    .state_rows_left     (granted_state.rows_left),
    .state_cols_left     (granted_state.cols_left),
    .state_cells         (granted_state.cells),
    .state_must_row_valid(granted_state.must_row_valid),
    .state_must_row      (granted_state.must_row),
    .state_must_col_valid(granted_state.must_col_valid),
    .state_must_col      (granted_state.must_col),
    .report_valid        (report.valid),
    .report_mem          (report.mem),
    .abort               (report.abort),
    .rrf_req             (rrf.req),
    .rrf_we              (rrf.we),
    .rrf_addr            (rrf.addr),
    .rrf_wdata           (rrf.wdata),
    .rrf_gnt             (rrf.gnt),
    .rrf_rvalid          (rrf.rvalid),
    .rrf_rdata           (rrf.rdata)
);
