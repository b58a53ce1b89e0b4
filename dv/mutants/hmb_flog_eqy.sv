// =============================================================================
// hmb_flog_eqy.sv : flat-port fail log for eqy proofs
// =============================================================================

module hmb_flog_eqy
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic        [ NUM_SLOTS-1:0]               start,
    input  logic        [ NUM_SLOTS-1:0][COLLAR_W-1:0] mem,
    input  run_mode_e   [ NUM_SLOTS-1:0]               mode,
    input  afail_t      [ NUM_SLOTS-1:0]               fail,
    input  logic                                       arm,
    input  logic                                       resume,
    input  logic        [FLOG_CNT_W-1:0]               stop_n,
    input  logic                                       rd_req,
    input  logic        [   FLOG_AW-1:0]               rd_entry,
    output logic                                       stop,
    output logic        [     FLOG_AW:0]               count,
    output logic        [          15:0]               dropped,
    output logic                                       rd_valid_seen,
    output flog_entry_t                                rd_word
);

  hmb_slot_if #(.NUM_SLOTS(NUM_SLOTS)) slot ();
  hmb_afail_if #(.NUM_SLOTS(NUM_SLOTS)) afail ();
  hmb_diag_if diag ();

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    assign slot.start[s] = start[s];
    assign slot.mem[s]   = mem[s];
    assign slot.mode[s]  = mode[s];
    assign afail.fail[s] = fail[s];
  end

  assign diag.arm      = arm;
  assign diag.resume   = resume;
  assign diag.stop_n   = stop_n;
  assign diag.rd_req   = rd_req;
  assign diag.rd_entry = rd_entry;
  assign stop          = diag.stop;
  assign count         = diag.count;
  assign dropped       = diag.dropped;

  // The register file takes the read data only with rd_valid, so the data is
  // compared in those cycles only. The valid bit itself is compared a cycle
  // later, which keeps its register out of the matched nets.
  assign rd_word       = diag.rd_valid ? diag.rd_data : '0;

  always_ff @(posedge clk) begin
    rd_valid_seen <= diag.rd_valid;
  end

  hmb_flog u_flog (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot),
      .afail(afail),
      .diag (diag)
  );

endmodule
