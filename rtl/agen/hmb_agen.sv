// =============================================================================
// hmb_agen.sv : slot address generator, tag history and fail lookup
// =============================================================================

module hmb_agen
  import hmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // memory setup
    input logic                 start,
    input logic [ COLLAR_W-1:0] start_mem,
    input logic [   ROWS_W-1:0] start_rows,
    input logic [MUX_LOG_W-1:0] start_mux_log2,
    input logic [    ROW_W-1:0] start_row_mask,
    input logic [    MUX_W-1:0] start_col_mask,
    input logic                 start_row_twist,

    // address control
    input  logic addr_load,
    input  logic load_down,
    input  logic load_col_fast,
    input  logic addr_step,
    output logic addr_last,

    // item issued this cycle
    input cmd_kind_e              item_kind,
    input logic                   item_write,
    input logic                   item_data,
    input bg_e                    item_bg,
    input logic      [ELEM_W-1:0] item_elem,
    input logic      [  OP_W-1:0] item_op,
    input logic      [LOOP_W-1:0] item_loop,

    // lane
    output cmd_t  lane_cmd,
    output logic  end_sent,
    input  fail_t lane_fail,

    // attributed fails
    output afail_t afail,
    output logic   tag_err
);

  // Tags older than this many items are no longer in flight. The round trip
  // stays below 32 cycles, and the margin keeps a late fail from being
  // dropped while the history entry is still intact.
  localparam logic [TAG_W-1:0] WINDOW_MAX = TAG_W'(48);

  // ===========================================================================
  // Memory geometry
  // ===========================================================================
  logic [ COLLAR_W-1:0] mem_q;
  logic [    ROW_W-1:0] rows_m1_q;
  logic [    ROW_W-1:0] rows_m2_q;
  logic                 rows_one_q;
  logic [MUX_LOG_W-1:0] mux_log2_q;
  logic [    MUX_W-1:0] mux_m1_q;
  logic [    MUX_W-1:0] mux_m2_q;
  logic                 mux_one_q;
  logic [    ROW_W-1:0] row_mask_q;
  logic [    MUX_W-1:0] col_mask_q;
  logic                 row_twist_q;
  logic [    ROW_W-1:0] start_rows_m1;
  logic [    MUX_W-1:0] start_mux_m1;

  assign start_rows_m1 = ROW_W'(start_rows - 1'b1);
  assign start_mux_m1  = MUX_W'((5'd1 << start_mux_log2) - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_q       <= '0;
      rows_m1_q   <= '0;
      rows_m2_q   <= '0;
      rows_one_q  <= 1'b1;
      mux_log2_q  <= '0;
      mux_m1_q    <= '0;
      mux_m2_q    <= '0;
      mux_one_q   <= 1'b1;
      row_mask_q  <= '0;
      col_mask_q  <= '0;
      row_twist_q <= 1'b0;
    end else if (start) begin
      mem_q       <= start_mem;
      rows_m1_q   <= start_rows_m1;
      rows_m2_q   <= ROW_W'(start_rows - 2'd2);
      rows_one_q  <= (start_rows <= ROWS_W'(1));
      mux_log2_q  <= start_mux_log2;
      mux_m1_q    <= start_mux_m1;
      mux_m2_q    <= start_mux_m1 - MUX_W'(1);
      mux_one_q   <= (start_mux_log2 == '0);
      row_mask_q  <= start_row_mask;
      col_mask_q  <= start_col_mask & start_mux_m1;
      row_twist_q <= start_row_twist;
    end
  end

  // ===========================================================================
  // Address counters
  // ===========================================================================
  // Physical row and column-mux position, with flags that mark the end value
  // of the current direction. Each flag is set from a compare against the
  // value before the last one, so no compare follows the counter add.
  logic [ROW_W-1:0] row_q;
  logic [MUX_W-1:0] col_q;
  logic             row_last_q;
  logic             col_last_q;
  logic             down_q;
  logic             col_fast_q;
  logic [ROW_W-1:0] row_first;
  logic [MUX_W-1:0] col_first;
  logic [ROW_W-1:0] row_penult;
  logic [MUX_W-1:0] col_penult;
  logic [ROW_W-1:0] row_next;
  logic [MUX_W-1:0] col_next;
  logic             row_wrap;
  logic             col_wrap;
  logic [ROW_W-1:0] load_rows_m1;
  logic [MUX_W-1:0] load_mux_m1;
  logic             load_rows_one;
  logic             load_mux_one;

  // the first element loads in the start cycle, before the geometry registers
  assign load_rows_m1 = start ? start_rows_m1 : rows_m1_q;
  assign load_mux_m1 = start ? start_mux_m1 : mux_m1_q;
  assign load_rows_one = start ? (start_rows <= ROWS_W'(1)) : rows_one_q;
  assign load_mux_one = start ? (start_mux_log2 == '0) : mux_one_q;

  assign row_first = down_q ? rows_m1_q : '0;
  assign col_first = down_q ? mux_m1_q : '0;
  assign row_penult = down_q ? ROW_W'(1) : rows_m2_q;
  assign col_penult = down_q ? MUX_W'(1) : mux_m2_q;
  assign row_next = down_q ? row_q - 1'b1 : row_q + 1'b1;
  assign col_next = down_q ? col_q - 1'b1 : col_q + 1'b1;

  // the fast coordinate wraps to its first value and the slow one steps
  assign row_wrap = !col_fast_q && row_last_q;
  assign col_wrap = col_fast_q && col_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_q      <= '0;
      col_q      <= '0;
      row_last_q <= 1'b1;
      col_last_q <= 1'b1;
      down_q     <= 1'b0;
      col_fast_q <= 1'b0;
    end else if (addr_load) begin
      row_q      <= load_down ? load_rows_m1 : '0;
      col_q      <= load_down ? load_mux_m1 : '0;
      row_last_q <= load_rows_one;
      col_last_q <= load_mux_one;
      down_q     <= load_down;
      col_fast_q <= load_col_fast;
    end else if (addr_step) begin
      if (row_wrap) begin
        row_q      <= row_first;
        row_last_q <= rows_one_q;
        col_q      <= col_next;
        col_last_q <= (col_q == col_penult);
      end else if (col_wrap) begin
        col_q      <= col_first;
        col_last_q <= mux_one_q;
        row_q      <= row_next;
        row_last_q <= (row_q == row_penult);
      end else if (col_fast_q) begin
        col_q      <= col_next;
        col_last_q <= (col_q == col_penult);
      end else begin
        row_q      <= row_next;
        row_last_q <= (row_q == row_penult);
      end
    end
  end

  assign addr_last = row_last_q && col_last_q;

  // ===========================================================================
  // Scrambling and command format
  // ===========================================================================
  logic  [ ROW_W-1:0] lrow;
  logic  [ MUX_W-1:0] lcol;
  logic  [ADDR_W-1:0] laddr;
  logic               issue;
  cmd_t               cmd_d;
  cmd_t               cmd_q;
  logic  [ TAG_W-1:0] tag_q;
  hist_t              hist_wdata;

  assign lrow  = row_q ^ row_mask_q ^ {{(ROW_W - 1) {1'b0}}, row_twist_q & row_q[1]};
  assign lcol  = col_q ^ col_mask_q;
  assign laddr = (lrow << mux_log2_q) | ADDR_W'(lcol);
  assign issue = (item_kind == CMD_OP) || (item_kind == CMD_END);

  always_comb begin
    cmd_d = '0;
    unique case (item_kind)
      CMD_SELECT: begin
        cmd_d.kind = CMD_SELECT;
        cmd_d.addr = ADDR_W'(start_mem);
      end
      CMD_OP: begin
        cmd_d.kind    = CMD_OP;
        cmd_d.write   = item_write;
        cmd_d.data    = item_data;
        cmd_d.bg      = item_bg;
        cmd_d.row_par = row_q[0];
        cmd_d.col_par = col_q[0];
        cmd_d.addr    = laddr;
        cmd_d.tag     = tag_q;
      end
      CMD_END: begin
        cmd_d.kind = CMD_END;
        cmd_d.tag  = tag_q;
      end
      default: cmd_d = '0;
    endcase
  end

  always_comb begin
    hist_wdata = '0;
    if (item_kind == CMD_OP) begin
      hist_wdata.row  = lrow;
      hist_wdata.col  = lcol;
      hist_wdata.elem = item_elem;
      hist_wdata.op   = item_op;
      hist_wdata.loop = item_loop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else begin
      cmd_q <= cmd_d;
    end
  end

  assign lane_cmd = cmd_q;
  assign end_sent = (cmd_q.kind == CMD_END);

  // ===========================================================================
  // Tag history
  // ===========================================================================
  fail_t fail_q;
  logic  fail_any_q;
  hist_t hist_rdata;

  hmb_ram_1r1w #(
      .WIDTH($bits(hist_t)),
      .DEPTH(HIST_DEPTH)
  ) u_hist (
      .clk  (clk),
      .wen  (issue),
      .waddr(tag_q),
      .wdata(hist_wdata),
      .ren  (fail_any_q),
      .raddr(fail_q.tag),
      .rdata(hist_rdata)
  );

  // ===========================================================================
  // In-flight window
  // ===========================================================================
  // The in-flight tags are the window_q tags just below tag_q. Fails return
  // in issue order, so an accepted fail retires its own tag and every older one.
  logic [TAG_W-1:0] window_q;
  logic [TAG_W-1:0] fail_dist;
  logic             in_flight;
  logic             accept;

  assign fail_dist = tag_q - fail_q.tag;
  assign in_flight = (fail_dist != '0) && (fail_dist <= window_q);
  assign accept    = fail_any_q && in_flight && (fail_q.collar == mem_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_q    <= '0;
      window_q <= '0;
    end else if (start) begin
      tag_q    <= '0;
      window_q <= '0;
    end else begin
      if (issue) begin
        tag_q <= tag_q + 1'b1;
      end
      if (accept) begin
        window_q <= fail_dist - 1'b1 + TAG_W'(issue);
      end else if (issue && (window_q != WINDOW_MAX)) begin
        window_q <= window_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Fail lookup
  // ===========================================================================
  logic              out_valid_q;
  logic              out_last_q;
  logic [DATA_W-1:0] out_bits_q;
  logic              tag_err_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_any_q  <= 1'b0;
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      tag_err_q   <= 1'b0;
    end else begin
      fail_any_q  <= lane_fail.valid || lane_fail.last;
      out_valid_q <= accept && fail_q.valid;
      out_last_q  <= accept && fail_q.last;
      tag_err_q   <= fail_any_q && !accept;
    end
  end

  // fail data is qualified by the flags above and needs no reset
  always_ff @(posedge clk) begin
    fail_q <= lane_fail;
  end

  // The bits are cleared ahead of their register rather than behind
  // out_valid_q, because that flop cannot drive every bit of the fail log
  // and RA1 inputs within the cycle.
  always_ff @(posedge clk) begin
    if (!rst_n || !(accept && fail_q.valid)) begin
      out_bits_q <= '0;
    end else begin
      out_bits_q <= fail_q.bits;
    end
  end

  always_comb begin
    afail       = '0;
    afail.valid = out_valid_q;
    afail.last  = out_last_q;
    afail.where = hist_rdata;
    afail.bits  = out_bits_q;
  end

  assign tag_err = tag_err_q;

endmodule
