// =============================================================================
// hmb_ra2_eqy.sv : flat-port RA2 solver for eqy proofs
// =============================================================================

module hmb_ra2_eqy
  import hmb_pkg::*;
  import hmb_build_pkg::*;
  import hmb_ra2_pkg::*;
(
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
    output logic        [STORE_DEPTH-1:0] probe_emit_search,
    output logic        [STORE_DEPTH-1:0] probe_emit_cols,
    output logic        [SPARE_CNT_W-1:0] probe_emit_rows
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
  // left unmatched by the RA2 scripts. Each probe shows one of them only in the
  // states that read it, and is matched, so that the proof carries the fact
  // from cycle to cycle without a cut through the solver state.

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

  assign in_search         = (u_ra2.solve_state == SEARCH);
  assign in_merge          = (u_ra2.solve_state == MERGE);
  assign in_emit           = (u_ra2.solve_state == EMIT);

  assign probe_busy        = (|u_ra2.eval_busy) && !in_search && SIDE;
  assign probe_search      = in_search && u_ra2.searched;
  assign probe_limit       = (|u_ra2.eval_busy) ? u_ra2.search_limit : '0;
  assign probe_verdict     = in_merge ? u_ra2.verdict : ST_NOT_TESTED;
  assign probe_merge       = in_merge && (u_ra2.verdict == ST_REPAIRED) && u_ra2.searched;
  assign probe_emit_search = in_emit ? u_ra2.emit_search : '0;
  assign probe_emit_cols   = in_emit ? u_ra2.emit_col_cells : '0;
  assign probe_emit_rows   = in_emit ? u_ra2.single_rows_left : '0;

  hmb_ra2 u_ra2 (
      .clk   (clk),
      .rst_n (rst_n),
      .slot  (slot.ra2),
      .fault (fault.ra2),
      .report(report.ra2),
      .rrf   (rrf.req_port)
  );

endmodule
