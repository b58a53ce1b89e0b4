// =============================================================================
// hmb_flog_sva.sv : fail log checker
// =============================================================================

module hmb_flog_sva
  import hmb_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         start,
    input run_mode_e                    mode,
    input logic                         fail_valid,
    input logic                         fail_last,
    input logic                         arm,
    input logic                         resume,
    input logic        [FLOG_CNT_W-1:0] stop_n,
    input logic                         stop,
    input logic                         write_en,
    input logic        [   FLOG_AW-1:0] write_addr,
    input logic        [     FLOG_AW:0] count,
    input logic        [          15:0] dropped,
    input logic                         rd_req,
    input logic        [   FLOG_AW-1:0] rd_entry,
    input logic                         rd_valid,
    input flog_entry_t                  rd_data
);

  default clocking cb @(posedge clk);
  endclocking

  // The checks wait for the first reset. An initial block gives the flag its
  // start value, because a random power-up 1 would enable them before it.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= reset_seen | ~rst_n;

  default disable iff (!rst_n || !reset_seen);

  localparam int unsigned FAILS_W = 16;

  // ===========================================================================
  // Reference run state
  // ===========================================================================
  logic               running_q;
  logic [FAILS_W-1:0] fails_q;
  logic [FAILS_W-1:0] limit_q;
  logic               clear;
  logic               fail_in;

  assign clear   = arm || resume;
  assign fail_in = running_q && fail_valid && !fail_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      fails_q   <= '0;
      limit_q   <= '0;
    end else begin
      if (start) begin
        running_q <= (mode == MODE_DIAG);
        limit_q   <= (stop_n > FLOG_CNT_W'(FLOG_STOP_MAX)) ? FAILS_W'(FLOG_STOP_MAX)
                                                            : FAILS_W'(stop_n);
      end else if (fail_last) begin
        running_q <= 1'b0;
      end
      if (start || clear) begin
        fails_q <= '0;
      end else if (fail_in && (fails_q != '1)) begin
        fails_q <= fails_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Writes and count
  // ===========================================================================
  a_count_max :
  assert property (count <= (FLOG_AW + 1)'(FLOG_DEPTH));

  a_one_write_per_cycle :
  assert property (!clear |=> count == $past(count) || count == $past(count) + 1'b1);

  a_write_at_count :
  assert property (write_en |-> {1'b0, write_addr} == count);

  a_write_is_fail :
  assert property (write_en |-> fail_in);

  a_fail_kept :
  assert property (fail_in && !clear |=> count == $past(
      count
  ) + 1'b1 || dropped == $past(
      dropped
  ) + 1'b1 || &$past(
      dropped
  ));

  a_drop_when_full :
  assert property (!clear && dropped != 16'hFFFF |=> dropped == $past(
      dropped
  ) || $past(
      count
  ) == (FLOG_AW + 1)'(FLOG_DEPTH));

  a_clear :
  assert property (clear |=> count == '0 && dropped == '0 && !stop);

  // nothing lost or duplicated since the last clear
  logic [17:0] offered_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      offered_q <= '0;
    end else if (fail_in && (offered_q != '1)) begin
      offered_q <= offered_q + 1'b1;
    end
  end

  a_count_plus_dropped :
  assert property (dropped != 16'hFFFF |-> offered_q == 18'(count) + 18'(dropped));

  a_quiet_clear :
  assert property (clear |-> !fail_in);

  a_start_after_end :
  assert property (start |-> !running_q);

  // An END that the address generator accepts in the start cycle reaches the
  // log one cycle later and ends the new run, and the new memory's fails are
  // lost. The END can come from a memory of any mode, because any END ends
  // the log's run.
  a_start_apart_from_end :
  assert property (start && mode == MODE_DIAG |-> !fail_last ##1 !fail_last);

  // ===========================================================================
  // Stop
  // ===========================================================================
  a_stop_running :
  assert property (stop |-> running_q);

  a_stop_at_limit :
  assert property ($rose(stop) |-> limit_q != '0 && fails_q == limit_q);

  a_stop_on_limit :
  assert property (fail_in && !clear && !start && limit_q != '0
                   && fails_q == limit_q - 1'b1 |=> stop);

  a_stop_held :
  assert property (stop && !clear && !start && !fail_last |=> stop);

  // ===========================================================================
  // Register file reads
  // ===========================================================================
  a_read_answer :
  assert property (rd_req |=> rd_valid);

  a_read_single :
  assert property (!rd_req |=> !rd_valid);

  a_read_above_count :
  assert property (rd_req && {1'b0, rd_entry} >= count |=> rd_data == '0);

endmodule

bind hmb_flog hmb_flog_sva u_flog_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (slot.start[DIAG_SLOT]),
    .mode      (slot.mode[DIAG_SLOT]),
    .fail_valid(afail.fail[DIAG_SLOT].valid),
    .fail_last (afail.fail[DIAG_SLOT].last),
    .arm       (diag.arm),
    .resume    (diag.resume),
    .stop_n    (diag.stop_n),
    .stop      (diag.stop),
    .write_en  (write_en),
    .write_addr(count_q[FLOG_AW-1:0]),
    .count     (diag.count),
    .dropped   (diag.dropped),
    .rd_req    (diag.rd_req),
    .rd_entry  (diag.rd_entry),
    .rd_valid  (diag.rd_valid),
    .rd_data   (diag.rd_data)
);
