// =============================================================================
// hmb_ra2_eqy.sv : flat-port RA2 solver for eqy proofs
// =============================================================================

module hmb_ra2_eqy
  import hmb_pkg::*;
  import hmb_build_pkg::*;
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
    output rrf_word_t                                  rrf_wdata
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

  hmb_ra2 u_ra2 (
      .clk   (clk),
      .rst_n (rst_n),
      .slot  (slot.ra2),
      .fault (fault.ra2),
      .report(report.ra2),
      .rrf   (rrf.req_port)
  );

endmodule
