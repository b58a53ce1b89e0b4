// =============================================================================
// hmb_rdist_sva.sv : chain streamer checks
// =============================================================================

module hmb_rdist_sva #(
    parameter int unsigned TOTAL   = 32,
    parameter int unsigned COUNT_W = 6
) (
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       running,
    input logic       finish,
    input logic       shift,
    input logic       walk_more,
    input logic [1:0] pending,
    input logic [1:0] buffered,
    input logic       image_valid,
    input logic       word_valid,
    input logic       count_end
);

  default clocking cb @(posedge clk);
  endclocking

  // The checks wait for the first reset. An initial block gives the flag its
  // start value, because a random power-up 1 would enable them before it.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= reset_seen | ~rst_n;

  default disable iff (!rst_n || !reset_seen);

  // ===========================================================================
  // Shift count
  // ===========================================================================
  logic [COUNT_W-1:0] shifts;
  logic               started;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      shifts <= '0;
    end else if (shift) begin
      shifts <= shifts + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else if (start) begin
      started <= 1'b1;
    end
  end

  a_shift_count_exact :
  assert property (finish |-> shifts == COUNT_W'(TOTAL));

  // The count since the last start bounds the shifts, so a chain that moves
  // before its first load, past its length or between loads is caught.
  a_no_shift_when_idle :
  assert property (shift |-> started && shifts < COUNT_W'(TOTAL));

  a_start_when_idle :
  assert property (start |-> !running);

  // ===========================================================================
  // Image stream
  // ===========================================================================
  a_images_end_with_count :
  assert property (running && count_end |-> !walk_more && pending == '0 &&
                                            buffered == '0 && !image_valid);

  a_buffer_no_overflow :
  assert property ({1'b0, pending} + {1'b0, buffered} <= 3'd2);

  a_return_expected :
  assert property (word_valid |-> pending != '0);

endmodule

bind hmb_rdist_chain hmb_rdist_sva #(
    .TOTAL  (TOTAL),
    .COUNT_W(COUNT_W)
) u_chain_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (start),
    .running    (running),
    .finish     (finish),
    .shift      (shift),
    .walk_more  (walk_more),
    .pending    (pending),
    .buffered   (buffered),
    .image_valid(image_valid),
    .word_valid (word_valid),
    .count_end  (count_end)
);
