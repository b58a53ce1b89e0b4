// =============================================================================
// hmb_pnr_seq.sv : plain-port layout wrapper of the sequencer
// =============================================================================

module hmb_pnr_seq
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // microcode store
    input  logic              uc_we,
    input  logic [ELEM_W-1:0] uc_elem,
    input  logic              uc_word,
    input  logic [      31:0] uc_wdata,
    input  logic [       3:0] uc_strb,
    output logic [      31:0] uc_rdata,
    output logic              uc_ready,
    output logic              uc_ready_next,
    output logic              uc_program_ok,

    // slots
    input  logic      [NUM_SLOTS-1:0]               slot_start,
    input  logic      [NUM_SLOTS-1:0][COLLAR_W-1:0] slot_mem,
    input  desc_t     [NUM_SLOTS-1:0]               slot_desc,
    input  run_mode_e [NUM_SLOTS-1:0]               slot_mode,
    input  logic                                    slot_abort,
    output logic      [NUM_SLOTS-1:0]               slot_busy,
    output logic      [NUM_SLOTS-1:0]               slot_end_sent,
    input  logic      [NUM_SLOTS-1:0]               slot_halt,

    // test bus lanes
    output cmd_t  [NUM_SLOTS-1:0] lane_cmd,
    input  fail_t [NUM_SLOTS-1:0] lane_fail,

    // attributed fails
    output afail_t [NUM_SLOTS-1:0] afail,
    output logic   [NUM_SLOTS-1:0] tag_err,

    // diagnosis
    input  logic diag_arm,
    input  logic diag_resume,
    input  logic diag_stop,
    output logic diag_stopped
);

  hmb_uc_if uc ();
  hmb_slot_if #(.NUM_SLOTS(NUM_SLOTS)) slot ();
  hmb_tbus_if #(.NUM_SLOTS(NUM_SLOTS)) lanes ();
  hmb_afail_if #(.NUM_SLOTS(NUM_SLOTS)) fails ();
  hmb_diag_if diag ();

  // microcode store
  assign uc.we         = uc_we;
  assign uc.elem       = uc_elem;
  assign uc.word       = uc_word;
  assign uc.wdata      = uc_wdata;
  assign uc.strb       = uc_strb;
  assign uc_rdata      = uc.rdata;
  assign uc_ready      = uc.ready;
  assign uc_ready_next = uc.ready_next;
  assign uc_program_ok = uc.program_ok;

  // slots, lanes and fails
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    assign slot.start[s]    = slot_start[s];
    assign slot.mem[s]      = slot_mem[s];
    assign slot.desc[s]     = slot_desc[s];
    assign slot.mode[s]     = slot_mode[s];
    assign slot_busy[s]     = slot.busy[s];
    assign slot_end_sent[s] = slot.end_sent[s];
    assign slot.halt[s]     = slot_halt[s];
    assign lane_cmd[s]      = lanes.cmd[s];
    assign lanes.fail[s]    = lane_fail[s];
    assign afail[s]         = fails.fail[s];
    assign tag_err[s]       = fails.tag_err[s];
  end

  assign slot.abort   = slot_abort;

  // diagnosis
  assign diag.arm     = diag_arm;
  assign diag.resume  = diag_resume;
  assign diag.stop    = diag_stop;
  assign diag_stopped = diag.stopped;

  hmb_seq u_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .uc   (uc.seq),
      .slot (slot.seq),
      .lanes(lanes.ctrl),
      .afail(fails.src),
      .diag (diag.seq)
  );

endmodule
