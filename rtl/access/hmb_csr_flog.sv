// =============================================================================
// hmb_csr_flog.sv : fail log registers and entry reads
// =============================================================================

module hmb_csr_flog
  import hmb_pkg::*;
#(
    parameter bit FAIL_LOG_EN = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // register writes
    input logic                  ctrl_write,
    input logic                  ptr_write,
    input logic [FLOG_CNT_W-1:0] wdata,

    // FLOG_DATA reads
    input logic       read,
    input logic       fetch,
    input logic       fetch_tap,
    input logic [2:0] word,

    // fail log
    hmb_diag_if.csr diag,

    // register values
    output logic [FLOG_CNT_W-1:0] stop_n,
    output logic [FLOG_CNT_W-1:0] count,
    output logic [          15:0] dropped,
    output logic [   FLOG_AW-1:0] ptr,

    // entry read
    output logic        held,
    output logic        waiting,
    output logic        done,
    output logic        done_tap,
    output logic [31:0] done_word
);

  localparam int unsigned WORD_W = 32;
  localparam logic [2:0] BITS_WORD0 = 3'd2;
  localparam logic [2:0] LAST_WORD = 3'(FLOG_WORDS - 1);
  localparam logic [FLOG_CNT_W-1:0] STOP_MAX = FLOG_CNT_W'(FLOG_STOP_MAX);

  // entry word fields
  localparam int unsigned W0_COLLAR = 0;
  localparam int unsigned W0_ELEM = 8;
  localparam int unsigned W0_OP = 12;
  localparam int unsigned W0_LOOP = 16;
  localparam int unsigned W1_ROW = 0;
  localparam int unsigned W1_COL = 16;

  if (FAIL_LOG_EN) begin : g_flog
    // =========================================================================
    // STOP_N and FLOG_PTR
    // =========================================================================
    logic [FLOG_CNT_W-1:0] stop_n_q;
    logic [   FLOG_AW-1:0] ptr_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stop_n_q <= '0;
        ptr_q    <= '0;
      end else begin
        if (ctrl_write) begin
          stop_n_q <= wdata;
        end
        if (ptr_write) begin
          ptr_q <= wdata[FLOG_AW-1:0];
        end else if (read && word == LAST_WORD) begin
          ptr_q <= ptr_q + 1'b1;
        end
      end
    end

    // the log sees STOP_N above 96 as 96
    assign diag.stop_n = (stop_n_q > STOP_MAX) ? STOP_MAX : stop_n_q;

    assign stop_n      = stop_n_q;
    assign ptr         = ptr_q;
    assign count       = FLOG_CNT_W'(diag.count);
    assign dropped     = diag.dropped;
    assign held        = {1'b0, ptr_q} < diag.count;

    // =========================================================================
    // Entry read
    // =========================================================================
    // One read is out at a time. The entry index and the word are kept from
    // the request until the log answers.
    logic               req_q;
    logic [FLOG_AW-1:0] entry_q;
    logic               waiting_q;
    logic [        2:0] word_q;
    logic               tap_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        req_q     <= 1'b0;
        waiting_q <= 1'b0;
        entry_q   <= '0;
        word_q    <= '0;
        tap_q     <= 1'b0;
      end else begin
        req_q     <= fetch;
        waiting_q <= fetch | (waiting_q & ~diag.rd_valid);
        if (fetch) begin
          entry_q <= ptr_q;
          word_q  <= word;
          tap_q   <= fetch_tap;
        end
      end
    end

    assign diag.rd_req   = req_q;
    assign diag.rd_entry = entry_q;
    assign waiting       = waiting_q;
    assign done          = waiting_q & diag.rd_valid;
    assign done_tap      = tap_q;

    // =========================================================================
    // Entry words
    // =========================================================================
    flog_entry_t entry;

    assign entry = diag.rd_data;

    always_comb begin
      done_word = '0;
      case (word_q)
        3'd0: begin
          done_word[W0_COLLAR+:COLLAR_W] = entry.collar;
          done_word[W0_ELEM+:ELEM_W]     = entry.where.elem;
          done_word[W0_OP+:OP_W]         = entry.where.op;
          done_word[W0_LOOP+:LOOP_W]     = entry.where.loop;
        end
        3'd1: begin
          done_word[W1_ROW+:ROW_W] = entry.where.row;
          done_word[W1_COL+:MUX_W] = entry.where.col;
        end
        3'd6: begin
          done_word[DATA_W-4*WORD_W-1:0] = entry.bits[DATA_W-1:4*WORD_W];
        end
        3'd2, 3'd3, 3'd4, 3'd5: begin
          done_word = entry.bits[WORD_W*32'(word_q-BITS_WORD0)+:WORD_W];
        end
        default: begin
          done_word = '0;
        end
      endcase
    end

  end else begin : g_no_flog
    // =========================================================================
    // Fail log absent
    // =========================================================================
    assign diag.stop_n   = '0;
    assign diag.rd_req   = 1'b0;
    assign diag.rd_entry = '0;

    assign stop_n        = '0;
    assign ptr           = '0;
    assign count         = '0;
    assign dropped       = '0;
    assign held          = 1'b0;
    assign waiting       = 1'b0;
    assign done          = 1'b0;
    assign done_tap      = 1'b0;
    assign done_word     = '0;

    logic unused_inputs;
    assign unused_inputs = ^{
      clk,
      rst_n,
      ctrl_write,
      ptr_write,
      wdata,
      read,
      fetch,
      fetch_tap,
      word,
      diag.rd_valid,
      diag.rd_data,
      diag.count,
      diag.dropped
    };
  end

endmodule
