// =============================================================================
// hmb_pnr_flog.sv : plain-port layout wrapper of the fail log
// =============================================================================

module hmb_pnr_flog
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // slots
    input logic      [NUM_SLOTS-1:0]               slot_start,
    input logic      [NUM_SLOTS-1:0][COLLAR_W-1:0] slot_mem,
    input run_mode_e [NUM_SLOTS-1:0]               slot_mode,

    // attributed fails
    input afail_t [NUM_SLOTS-1:0] afail,

    // diagnosis
    input  logic                         diag_arm,
    input  logic                         diag_resume,
    input  logic        [FLOG_CNT_W-1:0] diag_stop_n,
    output logic                         diag_stop,
    input  logic                         diag_rd_req,
    input  logic        [   FLOG_AW-1:0] diag_rd_entry,
    output logic                         diag_rd_valid,
    output flog_entry_t                  diag_rd_data,
    output logic        [     FLOG_AW:0] diag_count,
    output logic        [          15:0] diag_dropped
);

  hmb_slot_if #(.NUM_SLOTS(NUM_SLOTS)) slot ();
  hmb_afail_if #(.NUM_SLOTS(NUM_SLOTS)) fails ();
  hmb_diag_if diag ();

  // slots
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    assign slot.start[s] = slot_start[s];
    assign slot.mem[s]   = slot_mem[s];
    assign slot.mode[s]  = slot_mode[s];
    assign fails.fail[s] = afail[s];
  end

  // diagnosis
  assign diag.arm      = diag_arm;
  assign diag.resume   = diag_resume;
  assign diag.stop_n   = diag_stop_n;
  assign diag_stop     = diag.stop;
  assign diag.rd_req   = diag_rd_req;
  assign diag.rd_entry = diag_rd_entry;
  assign diag_rd_valid = diag.rd_valid;
  assign diag_rd_data  = diag.rd_data;
  assign diag_count    = diag.count;
  assign diag_dropped  = diag.dropped;

  hmb_flog u_flog (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot.flog),
      .afail(fails.dst),
      .diag (diag.flog)
  );

endmodule
