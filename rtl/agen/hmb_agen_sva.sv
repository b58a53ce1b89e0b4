// =============================================================================
// hmb_agen_sva.sv : address, tag and fail lookup checker
// =============================================================================

module hmb_agen_sva
  import hmb_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     start,
    input cmd_kind_e                item_kind,
    input logic                     addr_step,
    input logic                     addr_last,
    input logic      [   ROW_W-1:0] row_q,
    input logic      [   MUX_W-1:0] col_q,
    input logic                     row_last_q,
    input logic                     col_last_q,
    input logic                     down_q,
    input logic      [   ROW_W-1:0] rows_m1_q,
    input logic      [   MUX_W-1:0] mux_m1_q,
    input logic      [COLLAR_W-1:0] mem_q,
    input cmd_kind_e                lane_kind,
    input logic      [  ADDR_W-1:0] lane_addr,
    input logic      [   TAG_W-1:0] lane_tag,
    input logic                     fail_any_q,
    input logic                     fail_last,
    input logic      [   TAG_W-1:0] fail_tag,
    input logic                     accept,
    input logic      [   TAG_W-1:0] window_q
);

  default clocking cb @(posedge clk);
  endclocking

  // The checks wait for the first reset. An initial block gives the flag its
  // start value, because a random power-up 1 would enable them before it.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= reset_seen | ~rst_n;

  default disable iff (!rst_n || !reset_seen);

  localparam int unsigned ROUND_TRIP_MAX = 32;
  localparam int unsigned STAMP_W = 16;

  // ===========================================================================
  // Address counters
  // ===========================================================================
  a_row_range :
  assert property (item_kind == CMD_OP |-> row_q <= rows_m1_q);

  a_col_range :
  assert property (item_kind == CMD_OP |-> col_q <= mux_m1_q);

  a_row_flag :
  assert property (item_kind == CMD_OP |-> row_last_q == (row_q == (down_q ? '0 : rows_m1_q)));

  a_col_flag :
  assert property (item_kind == CMD_OP |-> col_last_q == (col_q == (down_q ? '0 : mux_m1_q)));

  a_step_not_last :
  assert property (addr_step |-> !addr_last);

  // ===========================================================================
  // Lane words and tags
  // ===========================================================================
  logic               lane_tagged;
  logic               seen_tag_q;
  logic [  TAG_W-1:0] last_tag_q;
  logic [STAMP_W-1:0] now_q;
  logic [STAMP_W-1:0] stamp_q       [HIST_DEPTH];
  logic               end_pending_q;
  logic [STAMP_W-1:0] end_stamp_q;

  assign lane_tagged = (lane_kind == CMD_OP) || (lane_kind == CMD_END);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_tag_q    <= 1'b0;
      last_tag_q    <= '0;
      now_q         <= '0;
      end_pending_q <= 1'b0;
      end_stamp_q   <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (start) begin
        seen_tag_q <= 1'b0;
      end else if (lane_tagged) begin
        seen_tag_q <= 1'b1;
        last_tag_q <= lane_tag;
      end
      if (lane_kind == CMD_END) begin
        end_pending_q <= 1'b1;
        end_stamp_q   <= now_q;
      end else if (accept && fail_last) begin
        end_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lane_tagged) begin
      stamp_q[lane_tag] <= now_q;
    end
  end

  a_tag_next :
  assert property (lane_tagged && seen_tag_q |-> lane_tag == last_tag_q + 1'b1);

  a_select_mem :
  assert property (lane_kind == CMD_SELECT |-> lane_addr == ADDR_W'(mem_q));

  // ===========================================================================
  // Round trip and in-flight window
  // ===========================================================================
  // the fail word reached the lane input one cycle before it is checked
  a_round_trip :
  assert property (accept |-> (now_q - stamp_q[fail_tag] - 1'b1) < STAMP_W'(ROUND_TRIP_MAX));

  a_end_returns :
  assert property (end_pending_q |-> (now_q - end_stamp_q) <= STAMP_W'(ROUND_TRIP_MAX + 1));

  a_window_max :
  assert property (window_q <= TAG_W'(48));

  a_accept_word :
  assert property (accept |-> fail_any_q);

endmodule

bind hmb_agen hmb_agen_sva u_agen_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .item_kind (item_kind),
    .addr_step (addr_step),
    .addr_last (addr_last),
    .row_q     (row_q),
    .col_q     (col_q),
    .row_last_q(row_last_q),
    .col_last_q(col_last_q),
    .down_q    (down_q),
    .rows_m1_q (rows_m1_q),
    .mux_m1_q  (mux_m1_q),
    .mem_q     (mem_q),
    .lane_kind (cmd_q.kind),
    .lane_addr (cmd_q.addr),
    .lane_tag  (cmd_q.tag),
    .fail_any_q(fail_any_q),
    .fail_last (fail_q.last),
    .fail_tag  (fail_q.tag),
    .accept    (accept),
    .window_q  (window_q)
);
