// =============================================================================
// hmb_sched_sva.sv : scheduler slot and budget checks
// =============================================================================

module hmb_sched_sva
  import hmb_pkg::*;
#(
    parameter int unsigned NUM_SLOTS  = 8,
    parameter int unsigned SLOT_IDX_W = 3,
    parameter int unsigned OUTSTAND_W = 9
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  head_pop,
    input logic [SLOT_IDX_W-1:0] free_slot,
    input logic [ NUM_SLOTS-1:0] slot_busy,
    input logic [ NUM_SLOTS-1:0] slot_start,
    input logic [ NUM_SLOTS-1:0] slot_released,
    input logic [  BUDGET_W-1:0] weight_used,
    input logic [  BUDGET_W-1:0] budget,
    input logic                  running,
    input logic                  report_valid,
    input logic [OUTSTAND_W-1:0] outstanding,
    input logic                  done,
    input logic                  busy,
    input logic                  rrf_req,
    input logic                  rrf_gnt,
    input logic                  rrf_we,
    input logic [  COLLAR_W-1:0] rrf_addr
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Slot grant
  // ===========================================================================
  a_start_onehot :
  assert property ($onehot0(slot_start));

  a_start_free_slot :
  assert property (head_pop |-> !slot_busy[free_slot]);

  a_start_lowest_free :
  assert property (head_pop |-> ((~slot_busy) & ((NUM_SLOTS'(1) << free_slot) - 1'b1)) == '0);

  a_start_only_running :
  assert property (head_pop |-> running);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    a_no_restart :
    assert property (slot_start[s] |-> $past(!slot_busy[s]));

    a_release_busy :
    assert property (slot_released[s] |-> slot_busy[s]);
  end

  // ===========================================================================
  // Budget and reports
  // ===========================================================================
  a_weight_in_budget :
  assert property (running |-> weight_used <= budget);

  a_idle_no_weight :
  assert property (!busy |-> weight_used == '0 && slot_busy == '0);

  a_report_expected :
  assert property (report_valid |-> outstanding != '0 || head_pop);

  a_done_pulse :
  assert property (done |=> !done);

  a_done_ends_busy :
  assert property (done |-> !busy);

  // ===========================================================================
  // Repair register file requests
  // ===========================================================================
  a_rrf_hold :
  assert property (rrf_req && !rrf_gnt |=> rrf_req && $stable(rrf_we) && $stable(rrf_addr));

endmodule

bind hmb_sched hmb_sched_sva #(
    .NUM_SLOTS (hmb_build_pkg::NUM_SLOTS),
    .SLOT_IDX_W((hmb_build_pkg::NUM_SLOTS > 1) ? $clog2(hmb_build_pkg::NUM_SLOTS) : 1),
    .OUTSTAND_W(OUTSTAND_W)
) u_sched_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .head_pop     (head_pop),
    .free_slot    (u_slots.free_slot),
    .slot_busy    (u_slots.slot_busy),
    .slot_start   (u_slots.start),
    .slot_released(u_slots.released),
    .weight_used  (u_slots.weight_used),
    .budget       (run.budget),
    .running      (state == RUN),
    .report_valid (report.valid),
    .outstanding  (outstanding),
    .done         (done),
    .busy         (run.busy),
    .rrf_req      (rrf.req),
    .rrf_gnt      (rrf.gnt),
    .rrf_we       (rrf.we),
    .rrf_addr     (rrf.addr)
);
