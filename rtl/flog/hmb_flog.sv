// =============================================================================
// hmb_flog.sv : diagnostic fail log
// =============================================================================

module hmb_flog
  import hmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hmb_slot_if.flog slot,
    hmb_afail_if.dst afail,
    hmb_diag_if.flog diag
);

  // Diagnosis runs one memory at a time, always in slot 0.
  localparam int unsigned DIAG_SLOT = 0;
  localparam int unsigned COUNT_W = FLOG_AW + 1;
  localparam int unsigned DROP_W = 16;
  localparam logic [FLOG_CNT_W-1:0] STOP_MAX = FLOG_CNT_W'(FLOG_STOP_MAX);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(FLOG_DEPTH);

  // ===========================================================================
  // Memory run
  // ===========================================================================
  // A DIAG memory runs from its start until its END returns.
  afail_t                  fail;
  logic                    clear;
  logic                    diag_start;
  logic                    run_q;
  logic   [  COLLAR_W-1:0] mem_q;
  logic                    stop_en_q;
  logic   [FLOG_CNT_W-1:0] stop_m1_q;
  logic   [FLOG_CNT_W-1:0] stop_lim;
  logic                    log_fail;
  logic                    run_end;

  assign fail       = afail.fail[DIAG_SLOT];
  assign clear      = diag.arm || diag.resume;
  assign diag_start = slot.start[DIAG_SLOT] && (slot.mode[DIAG_SLOT] == MODE_DIAG);
  assign stop_lim   = (diag.stop_n > STOP_MAX) ? STOP_MAX : diag.stop_n;
  assign log_fail   = run_q && fail.valid && !fail.last && !clear;
  assign run_end    = run_q && fail.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q     <= 1'b0;
      mem_q     <= '0;
      stop_en_q <= 1'b0;
      stop_m1_q <= '0;
    end else if (slot.start[DIAG_SLOT]) begin
      run_q     <= diag_start;
      mem_q     <= slot.mem[DIAG_SLOT];
      stop_en_q <= (stop_lim != '0);
      stop_m1_q <= stop_lim - 1'b1;
    end else if (run_end) begin
      run_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Stop
  // ===========================================================================
  // The fail count restarts with every memory and every resume. The stop
  // is held until the resume, or until the END returns when the slot had
  // already sent END and so ignores it.
  logic [FLOG_CNT_W-1:0] mem_fails_q;
  logic                  stop_q;
  logic                  stop_hit;

  assign stop_hit = log_fail && stop_en_q && (mem_fails_q == stop_m1_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_fails_q <= '0;
      stop_q      <= 1'b0;
    end else if (slot.start[DIAG_SLOT] || clear || run_end) begin
      mem_fails_q <= '0;
      stop_q      <= 1'b0;
    end else if (log_fail) begin
      if (mem_fails_q != '1) begin
        mem_fails_q <= mem_fails_q + 1'b1;
      end
      if (stop_hit) begin
        stop_q <= 1'b1;
      end
    end
  end

  assign diag.stop = stop_q;

  // ===========================================================================
  // Entry count and drops
  // ===========================================================================
  logic [COUNT_W-1:0] count_q;
  logic [ DROP_W-1:0] dropped_q;
  logic               full;
  logic               write_en;

  assign full     = (count_q == FULL);
  assign write_en = log_fail && !full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q   <= '0;
      dropped_q <= '0;
    end else if (clear) begin
      count_q   <= '0;
      dropped_q <= '0;
    end else if (write_en) begin
      count_q <= count_q + 1'b1;
    end else if (log_fail && (dropped_q != '1)) begin
      dropped_q <= dropped_q + 1'b1;
    end
  end

  assign diag.count   = count_q;
  assign diag.dropped = dropped_q;

  // ===========================================================================
  // Entry store
  // ===========================================================================
  flog_entry_t entry;
  flog_entry_t rd_entry_data;
  logic        rd_valid_q;
  logic        rd_held_q;

  always_comb begin
    entry        = '0;
    entry.collar = mem_q;
    entry.where  = fail.where;
    entry.bits   = fail.bits;
  end

  hmb_ram_1r1w #(
      .WIDTH($bits(flog_entry_t)),
      .DEPTH(FLOG_DEPTH)
  ) u_entries (
      .clk  (clk),
      .wen  (write_en),
      .waddr(count_q[FLOG_AW-1:0]),
      .wdata(entry),
      .ren  (diag.rd_req),
      .raddr(diag.rd_entry),
      .rdata(rd_entry_data)
  );

  // ===========================================================================
  // Register file reads
  // ===========================================================================
  // An entry at or above the count reads as zero, because the store is not
  // cleared with the log.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_held_q  <= 1'b0;
    end else begin
      rd_valid_q <= diag.rd_req;
      if (diag.rd_req) begin
        rd_held_q <= ({1'b0, diag.rd_entry} < count_q);
      end
    end
  end

  assign diag.rd_valid = rd_valid_q;
  assign diag.rd_data  = rd_held_q ? rd_entry_data : '0;

endmodule
