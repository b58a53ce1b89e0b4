// =============================================================================
// hmb_seq_diag_sva.sv : table readiness and diagnosis stop checker
// =============================================================================

module hmb_seq_diag_sva
  import hmb_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter int unsigned SETTLE    = 4
) (
    input logic      clk,
    input logic      rst_n,
    input logic      uc_we,
    input logic      uc_ready,
    input logic      uc_ready_next,
    input logic      program_ok,
    input logic      start        [NUM_SLOTS],
    input logic      stop,
    input logic      resume,
    input logic      stopped,
    input cmd_kind_e lane_kind,
    input logic      fail_valid,
    input logic      fail_last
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
  // Table readiness
  // ===========================================================================
  logic any_start;

  always_comb begin
    any_start = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      any_start = any_start | start[s];
    end
  end

  a_start_ready :
  assert property (any_start |-> uc_ready);

  a_start_program_ok :
  assert property (any_start |-> program_ok);

  a_ready_low :
  assert property (uc_we |=> !uc_ready [* SETTLE]);

  a_ready_back :
  assert property (uc_we ##1 !uc_we [* SETTLE] |=> uc_ready);

  // ready_next leads ready by exactly one cycle unless a write intervenes,
  // and the program check is final once it is high
  a_ready_next_ahead :
  assert property (uc_ready_next && !uc_we |=> uc_ready);

  a_ready_next_early :
  assert property (!uc_ready_next |=> !uc_ready);

  a_program_ok_final :
  assert property (uc_ready_next && !uc_we |=> $stable(program_ok));

  // ===========================================================================
  // Diagnosis slot
  // ===========================================================================
  // Every result of an issued operation reaches the log before STOPPED.
  a_stopped_quiet :
  assert property (stopped |-> !fail_valid && !fail_last);

  a_stopped_no_op :
  assert property (stopped |-> lane_kind != CMD_OP);

  a_stopped_after_stop :
  assert property ($rose(stopped) |-> $past(stop));

  a_resume_when_stopped :
  assert property (resume |-> stopped);

endmodule

bind hmb_seq hmb_seq_diag_sva #(
    .NUM_SLOTS(NUM_SLOTS),
    .SETTLE   (SETTLE)
) u_seq_diag_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .uc_we        (uc.we),
    .uc_ready     (uc.ready),
    .uc_ready_next(uc.ready_next),
    .program_ok   (uc.program_ok),
    .start        (slot.start),
    .stop         (diag.stop),
    .resume       (diag.resume),
    .stopped      (diag.stopped),
    .lane_kind    (lanes.cmd[DIAG_SLOT].kind),
    .fail_valid   (afail.fail[DIAG_SLOT].valid),
    .fail_last    (afail.fail[DIAG_SLOT].last)
);
