// =============================================================================
// hmb_ra2_wb.sv : RA2 repair write-back and report
// =============================================================================

module hmb_ra2_wb
  import hmb_pkg::*;
  import hmb_build_pkg::*;
  import hmb_ra2_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // solved memory
    input  logic     job_valid,
    input  ra2_job_t job,
    output logic     job_ready,

    hmb_report_if.ra2   report,
    hmb_rrf_if.req_port rrf
);

  typedef enum logic [2:0] {
    WB_IDLE   = 3'd0,
    WB_READ   = 3'd1,
    WB_WAIT   = 3'd2,
    WB_PLACE  = 3'd3,
    WB_WRITE  = 3'd4,
    WB_REPORT = 3'd5
  } wb_state_e;

  wb_state_e                                wb_state;

  // ===========================================================================
  // Job capture
  // ===========================================================================
  logic        [   COLLAR_W-1:0]            held_mem;
  logic        [ LINE_CNT_W-1:0]            row_count;
  logic        [ LINE_CNT_W-1:0]            col_count;
  logic        [ SPARE_ROWS-1:0][ROW_W-1:0] row_list;
  logic        [ SPARE_COLS-1:0][ IO_W-1:0] col_list;
  logic        [SPARE_CNT_W-1:0]            spare_rows;
  logic        [SPARE_CNT_W-1:0]            spare_cols;
  mem_status_e                              status;
  rrf_word_t                                word;
  rrf_word_t                                placed;
  logic                                     fits;

  assign job_ready = (wb_state == WB_IDLE);

  always_ff @(posedge clk) begin
    if (job_valid && job_ready) begin
      held_mem   <= job.mem;
      row_count  <= job.row_count;
      col_count  <= job.col_count;
      row_list   <= job.row;
      col_list   <= job.col;
      spare_rows <= desc_of(job.mem).spare_rows;
      spare_cols <= desc_of(job.mem).spare_cols;
    end
  end

  // ===========================================================================
  // Spare placement
  // ===========================================================================
  // The k-th new line goes to the k-th spare above the highest valid one of
  // its kind. A free spare below a valid one stays unused, because the collar
  // lets the higher index win and a new spare must override every older one.
  always_comb begin
    spare_use_t                  used;
    logic       [LINE_CNT_W-1:0] free_rows;
    logic       [LINE_CNT_W-1:0] free_cols;
    used      = spare_use_of(word, spare_rows, spare_cols);
    placed    = word;
    free_rows = '0;
    free_cols = '0;
    for (int unsigned i = 0; i < SPARE_ROWS; i++) begin
      if ((SPARE_CNT_W'(i) >= used.rows) && (SPARE_CNT_W'(i) < spare_rows)) begin
        if (free_rows < row_count) begin
          placed.row[i].valid = 1'b1;
          placed.row[i].fused = 1'b0;
          placed.row[i].fresh = 1'b1;
          placed.row[i].addr  = row_list[free_rows[SPARE_W-1:0]];
        end
        free_rows = free_rows + 1'b1;
      end
    end
    for (int unsigned i = 0; i < SPARE_COLS; i++) begin
      if ((SPARE_CNT_W'(i) >= used.cols) && (SPARE_CNT_W'(i) < spare_cols)) begin
        if (free_cols < col_count) begin
          placed.col[i].valid = 1'b1;
          placed.col[i].fused = 1'b0;
          placed.col[i].fresh = 1'b1;
          placed.col[i].addr  = ROW_W'(col_list[free_cols[SPARE_W-1:0]]);
        end
        free_cols = free_cols + 1'b1;
      end
    end
    fits = (row_count <= free_rows) && (col_count <= free_cols);
  end

  // ===========================================================================
  // Read, modify, write
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (((wb_state == WB_READ) && rrf.gnt) || (wb_state == WB_WAIT)) begin
      if (rrf.rvalid) begin
        word <= rrf.rdata;
      end
    end else if (wb_state == WB_PLACE) begin
      word <= placed;
    end
  end

  // The scheduler drops the report of an aborted memory, so after an ABORT a
  // job that reaches PLACE, or still waits for its write grant, writes nothing
  // and its word keeps the spares it had. That wait is the one place where a
  // raised request is dropped before its grant.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_state <= WB_IDLE;
      status   <= ST_NOT_TESTED;
    end else begin
      case (wb_state)
        WB_IDLE: begin
          if (job_valid) begin
            status   <= job.status;
            wb_state <= job.write ? WB_READ : WB_REPORT;
          end
        end
        WB_READ: begin
          if (rrf.gnt) begin
            wb_state <= rrf.rvalid ? WB_PLACE : WB_WAIT;
          end
        end
        WB_WAIT: begin
          if (rrf.rvalid) begin
            wb_state <= WB_PLACE;
          end
        end
        WB_PLACE: begin
          if (report.abort) begin
            status   <= ST_NOT_TESTED;
            wb_state <= WB_REPORT;
          end else if (fits) begin
            wb_state <= WB_WRITE;
          end else begin
            // lines that no longer fit the word are never written
            status   <= ST_IRREPARABLE;
            wb_state <= WB_REPORT;
          end
        end
        WB_WRITE: begin
          if (rrf.gnt) begin
            wb_state <= WB_REPORT;
          end else if (report.abort) begin
            status   <= ST_NOT_TESTED;
            wb_state <= WB_REPORT;
          end
        end
        WB_REPORT: begin
          wb_state <= WB_IDLE;
        end
        default: begin
          wb_state <= WB_IDLE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign rrf.req   = (wb_state == WB_READ) || (wb_state == WB_WRITE);
  assign rrf.we    = (wb_state == WB_WRITE);
  assign rrf.addr  = held_mem;
  assign rrf.wdata = word;

  assign report.valid  = (wb_state == WB_REPORT);
  assign report.mem    = held_mem;
  assign report.status = status;

endmodule
