// =============================================================================
// hmb_pnr_ra2.sv : plain-port layout wrapper of RA2
// =============================================================================

module hmb_pnr_ra2
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // slots
    input  logic      [NUM_SLOTS-1:0]               slot_start,
    input  logic      [NUM_SLOTS-1:0][COLLAR_W-1:0] slot_mem,
    input  run_mode_e [NUM_SLOTS-1:0]               slot_mode,
    output logic      [NUM_SLOTS-1:0]               slot_released,

    // fault state
    input  fault_state_t [NUM_SLOTS-1:0] fault_state,
    output logic         [NUM_SLOTS-1:0] fault_take,

    // report
    output logic                       report_valid,
    output logic        [COLLAR_W-1:0] report_mem,
    output mem_status_e                report_status,
    input  logic                       report_abort,

    // repair register file
    output logic                     rrf_req,
    output logic                     rrf_we,
    output logic      [COLLAR_W-1:0] rrf_addr,
    output rrf_word_t                rrf_wdata,
    input  logic                     rrf_gnt,
    input  logic                     rrf_rvalid,
    input  rrf_word_t                rrf_rdata
);

  hmb_slot_if #(.NUM_SLOTS(NUM_SLOTS)) slot ();
  hmb_fault_if #(.NUM_SLOTS(NUM_SLOTS)) fault ();
  hmb_report_if report ();
  hmb_rrf_if rrf ();

  // slots
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    assign slot.start[s]    = slot_start[s];
    assign slot.mem[s]      = slot_mem[s];
    assign slot.mode[s]     = slot_mode[s];
    assign slot_released[s] = slot.released[s];
    assign fault.state[s]   = fault_state[s];
    assign fault_take[s]    = fault.take[s];
  end

  // report
  assign report_valid  = report.valid;
  assign report_mem    = report.mem;
  assign report_status = report.status;
  assign report.abort  = report_abort;

  // repair register file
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
