// =============================================================================
// hmb_seq_tb.sv : sequencer unit testbench top
// =============================================================================

module hmb_seq_tb
  import hmb_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = hmb_build_pkg::NUM_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // microcode port
    input  logic              uc_we,
    input  logic [ELEM_W-1:0] uc_elem,
    input  logic              uc_word,
    input  logic [      31:0] uc_wdata,
    input  logic [       3:0] uc_strb,
    output logic [      31:0] uc_rdata,
    output logic              uc_ready,
    output logic              uc_ready_next,
    output logic              uc_program_ok,

    // slot control
    input  logic [NUM_SLOTS-1:0]                start,
    input  logic [NUM_SLOTS-1:0][ COLLAR_W-1:0] mem,
    input  logic [NUM_SLOTS-1:0][   ROWS_W-1:0] rows,
    input  logic [NUM_SLOTS-1:0][MUX_LOG_W-1:0] mux_log2,
    input  logic [NUM_SLOTS-1:0][    ROW_W-1:0] row_mask,
    input  logic [NUM_SLOTS-1:0][    MUX_W-1:0] col_mask,
    input  logic [NUM_SLOTS-1:0]                row_twist,
    input  logic [NUM_SLOTS-1:0][   DIST_W-1:0] distance,
    input  logic [NUM_SLOTS-1:0][          1:0] read_lat,
    input  logic                                slot_abort,
    input  logic [NUM_SLOTS-1:0]                halt,
    output logic [NUM_SLOTS-1:0]                busy,
    output logic [NUM_SLOTS-1:0]                end_sent,

    // diagnosis stop of slot 0, from the bench or from the fail log
    input  logic diag_stop,
    input  logic diag_resume,
    output logic diag_stopped,
    input  logic flog_en,
    input  logic diag_mode,

    // fail log
    input  logic                           flog_arm,
    input  logic [         FLOG_CNT_W-1:0] flog_stop_n,
    output logic                           flog_stop,
    input  logic                           flog_rd_req,
    input  logic [            FLOG_AW-1:0] flog_rd_entry,
    output logic                           flog_rd_valid,
    output logic [$bits(flog_entry_t)-1:0] flog_rd_data,
    output logic [              FLOG_AW:0] flog_count,
    output logic [                   15:0] flog_dropped,

    // lanes
    output logic [NUM_SLOTS-1:0][  $bits(cmd_t)-1:0] cmd,
    input  logic [NUM_SLOTS-1:0][ $bits(fail_t)-1:0] fail,
    output logic [NUM_SLOTS-1:0][$bits(afail_t)-1:0] afail,
    output logic [NUM_SLOTS-1:0]                     tag_err
);

  hmb_uc_if uc ();
  hmb_slot_if #(.NUM_SLOTS(NUM_SLOTS)) slot ();
  hmb_tbus_if #(.NUM_SLOTS(NUM_SLOTS)) lanes ();
  hmb_afail_if #(.NUM_SLOTS(NUM_SLOTS)) afail_bus ();
  hmb_diag_if diag ();
  hmb_diag_if diag_log ();

  // ===========================================================================
  // Flat ports to interfaces
  // ===========================================================================
  assign uc.we              = uc_we;
  assign uc.elem            = uc_elem;
  assign uc.word            = uc_word;
  assign uc.wdata           = uc_wdata;
  assign uc.strb            = uc_strb;
  assign uc_rdata           = uc.rdata;
  assign uc_ready           = uc.ready;
  assign uc_ready_next      = uc.ready_next;
  assign uc_program_ok      = uc.program_ok;

  assign diag.arm           = flog_arm;
  assign diag.resume        = diag_resume;
  assign diag.stop          = flog_en ? diag_log.stop : diag_stop;
  assign diag_stopped       = diag.stopped;

  assign diag_log.arm       = flog_arm;
  assign diag_log.resume    = diag_resume;
  assign diag_log.stop_n    = flog_stop_n;
  assign diag_log.rd_req    = flog_rd_req;
  assign diag_log.rd_entry  = flog_rd_entry;
  assign flog_stop          = diag_log.stop;
  assign flog_rd_valid      = diag_log.rd_valid;
  assign flog_rd_data       = diag_log.rd_data;
  assign flog_count         = diag_log.count;
  assign flog_dropped       = diag_log.dropped;

  assign slot.abort         = slot_abort;
  assign slot.abort_stop_en = 1'b0;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    desc_t desc;

    always_comb begin
      desc           = '0;
      desc.rows      = rows[s];
      desc.mux_log2  = mux_log2[s];
      desc.row_mask  = row_mask[s];
      desc.col_mask  = col_mask[s];
      desc.row_twist = row_twist[s];
      desc.distance  = distance[s];
      desc.read_lat  = read_lat[s];
    end

    assign slot.start[s]      = start[s];
    assign slot.mem[s]        = mem[s];
    assign slot.desc[s]       = desc;
    assign slot.mode[s]       = (s == 0 && diag_mode) ? MODE_DIAG : MODE_TEST;
    assign slot.rows_avail[s] = '0;
    assign slot.cols_avail[s] = '0;
    assign slot.halt[s]       = halt[s];
    assign slot.released[s]   = 1'b0;
    assign busy[s]            = slot.busy[s];
    assign end_sent[s]        = slot.end_sent[s];

    assign cmd[s]             = lanes.cmd[s];
    assign lanes.fail[s]      = fail_t'(fail[s]);
    assign afail[s]           = afail_bus.fail[s];
    assign tag_err[s]         = afail_bus.tag_err[s];
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  hmb_seq #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .uc   (uc.seq),
      .slot (slot.seq),
      .lanes(lanes.ctrl),
      .afail(afail_bus.src),
      .diag (diag.seq)
  );

  hmb_flog u_flog (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot.flog),
      .afail(afail_bus.dst),
      .diag (diag_log.flog)
  );

endmodule
