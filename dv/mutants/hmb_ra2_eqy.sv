// =============================================================================
// hmb_ra2_eqy.sv : flat-port RA2 solver for eqy proofs
// =============================================================================

module hmb_ra2_eqy
  import hmb_pkg::*;
  import hmb_build_pkg::*;
  import hmb_ra2_pkg::*;
#(
    localparam int unsigned EVAL_W = 1 + ROUND_W + CHOICE_W + STORE_DEPTH + STEP_W,
    localparam int unsigned BEST_W = 1 + STEP_W + CHOICE_W
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic         [NUM_SLOTS-1:0]               start,
    input  logic         [NUM_SLOTS-1:0][COLLAR_W-1:0] mem,
    input  run_mode_e    [NUM_SLOTS-1:0]               mode,
    input  fault_state_t [NUM_SLOTS-1:0]               state,
    input  logic                                       rrf_gnt,
    input  logic                                       rrf_rvalid,
    input  rrf_word_t                                  rrf_rdata,
    output logic         [NUM_SLOTS-1:0]               take,
    output logic         [NUM_SLOTS-1:0]               released,
    output logic                                       report_valid,
    output logic         [ COLLAR_W-1:0]               report_mem,
    output mem_status_e                                report_status,
    input  logic                                       report_abort,
    output logic                                       rrf_req,
    output logic                                       rrf_we,
    output logic         [ COLLAR_W-1:0]               rrf_addr,
    output rrf_word_t                                  rrf_wdata,

    // solver probes
    output logic                          probe_busy,
    output logic                          probe_search,
    output logic        [     STEP_W-1:0] probe_limit,
    output mem_status_e                   probe_verdict,
    output logic                          probe_merge,
    output logic        [STORE_DEPTH-1:0] probe_emit_covered,
    output logic        [   CHOICE_W-1:0] probe_emit_order,
    output logic        [SPARE_CNT_W-1:0] probe_emit_rows,

    // evaluator probes
    output logic [NUM_EVAL-1:0][EVAL_W-1:0] probe_eval,
    output logic [NUM_EVAL-1:0][BEST_W-1:0] probe_best
);

  hmb_slot_if #(.NUM_SLOTS(NUM_SLOTS)) slot ();
  hmb_fault_if #(.NUM_SLOTS(NUM_SLOTS)) fault ();
  hmb_report_if report ();
  hmb_rrf_if rrf ();

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    assign slot.start[s]  = start[s];
    assign slot.mem[s]    = mem[s];
    assign slot.mode[s]   = mode[s];
    assign fault.state[s] = state[s];
    assign take[s]        = fault.take[s];
    assign released[s]    = slot.released[s];
  end

  assign report_valid  = report.valid;
  assign report_mem    = report.mem;
  assign report_status = report.status;
  assign report.abort  = report_abort;
  assign rrf_req       = rrf.req;
  assign rrf_we        = rrf.we;
  assign rrf_addr      = rrf.addr;
  assign rrf_wdata     = rrf.wdata;
  assign rrf.gnt       = rrf_gnt;
  assign rrf.rvalid    = rrf_rvalid;
  assign rrf.rdata     = rrf_rdata;

  // ===========================================================================
  // Solver probes
  // ===========================================================================
  // The search flag, the search limit, the verdict and the emit registers are
  // left unmatched by the RA2 scripts, and so are the evaluators by M78.eqy.
  // Each probe shows one of them only in the states that read it, and is
  // matched, so that the proof carries the fact from cycle to cycle without a
  // cut through the solver state.

  // The state codes are copied from hmb_ra2, whose state type is local to the
  // module and cannot be named from here.
  localparam logic [2:0] SEARCH = 3'd2;
  localparam logic [2:0] MERGE = 3'd3;
  localparam logic [2:0] EMIT = 3'd4;

  // The gate side is read with HMB_EQY_GATE, so that a probe can hold a fact
  // of each design on its own. probe_busy is one on the gate side only when
  // an evaluator runs outside SOLVE_SEARCH, so matching it proves that this
  // never happens, and every later cycle may rely on it.
`ifdef HMB_EQY_GATE
  localparam bit SIDE = 1'b1;
`else
  localparam bit SIDE = 1'b0;
`endif

  logic in_search;
  logic in_merge;
  logic in_emit;

  assign in_search          = (u_ra2.solve_state == SEARCH);
  assign in_merge           = (u_ra2.solve_state == MERGE);
  assign in_emit            = (u_ra2.solve_state == EMIT);

  assign probe_search       = in_search && u_ra2.searched;
  assign probe_verdict      = in_merge ? u_ra2.verdict : ST_NOT_TESTED;
  assign probe_merge        = in_merge && (u_ra2.verdict == ST_REPAIRED) && u_ra2.searched;
  assign probe_emit_covered = in_emit ? u_ra2.emit_covered : '0;
  assign probe_emit_order   = (in_emit && u_ra2.emit_from_search) ? u_ra2.emit_order : '0;
  assign probe_emit_rows    = in_emit ? u_ra2.emit_rows_left : '0;

  // A script that leaves the evaluators unmatched reads both sides with
  // HMB_EQY_EVAL_FREE, because there an evaluator may run outside a search
  // after reset. The probes of the limit and of a running evaluator then stay
  // zero, and the evaluator probes show the state of each evaluator in a
  // search and its best ordering while a search or its merge reads it. The
  // other scripts leave the evaluator probes at zero, because there the
  // search flag of a merge may differ.
`ifdef HMB_EQY_EVAL_FREE
  assign probe_busy  = 1'b0;
  assign probe_limit = '0;

  for (genvar e = 0; e < NUM_EVAL; e++) begin : g_eval_probe
    assign probe_eval[e] = in_search ? {
        u_ra2.g_eval[e].u_eval.active,
        u_ra2.g_eval[e].u_eval.round,
        u_ra2.g_eval[e].u_eval.order,
        u_ra2.g_eval[e].u_eval.covered,
        u_ra2.g_eval[e].u_eval.used
    } : '0;
    assign probe_best[e] = ((in_search || (in_merge && u_ra2.searched)) &&
                            u_ra2.g_eval[e].u_eval.found) ? {
        1'b1, u_ra2.g_eval[e].u_eval.best_steps, u_ra2.g_eval[e].u_eval.best_order
    } : '0;
  end
`else
  assign probe_busy  = (|u_ra2.eval_busy) && !in_search && SIDE;
  assign probe_limit = (|u_ra2.eval_busy) ? u_ra2.search_limit : '0;
  assign probe_eval  = '0;
  assign probe_best  = '0;
`endif

  hmb_ra2 u_ra2 (
      .clk   (clk),
      .rst_n (rst_n),
      .slot  (slot.ra2),
      .fault (fault.ra2),
      .report(report.ra2),
      .rrf   (rrf.req_port)
  );

endmodule
