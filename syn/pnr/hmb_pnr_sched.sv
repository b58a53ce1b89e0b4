// =============================================================================
// hmb_pnr_sched.sv : plain-port layout wrapper of the scheduler
// =============================================================================

module hmb_pnr_sched
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // run command and status
    input  logic                                    run_cmd_valid,
    input  opcode_e                                 run_cmd,
    input  logic    [MAX_COLLARS-1:0]               run_enable,
    input  logic    [   BUDGET_W-1:0]               run_budget,
    input  logic                                    run_abort_stop_en,
    input  logic                                    run_rrf_access,
    output logic                                    run_busy,
    output logic                                    run_stopped,
    output logic                                    run_done,
    output logic                                    run_cmd_err,
    output logic                                    run_weight_skip,
    output logic    [MAX_COLLARS-1:0][STATUS_W-1:0] run_mem_status,
    output logic    [           15:0]               run_cnt_pass,
    output logic    [           15:0]               run_cnt_fail,
    output logic    [           15:0]               run_cnt_repaired,
    output logic    [           15:0]               run_cnt_irreparable,
    output logic    [           31:0]               run_run_cycles,

    // slots
    output logic      [NUM_SLOTS-1:0]                  slot_start,
    output logic      [NUM_SLOTS-1:0][   COLLAR_W-1:0] slot_mem,
    output desc_t     [NUM_SLOTS-1:0]                  slot_desc,
    output run_mode_e [NUM_SLOTS-1:0]                  slot_mode,
    output logic      [NUM_SLOTS-1:0][SPARE_CNT_W-1:0] slot_rows_avail,
    output logic      [NUM_SLOTS-1:0][SPARE_CNT_W-1:0] slot_cols_avail,
    output logic                                       slot_abort,
    output logic                                       slot_abort_stop_en,
    input  logic      [NUM_SLOTS-1:0]                  slot_busy,
    input  logic      [NUM_SLOTS-1:0]                  slot_end_sent,
    input  logic      [NUM_SLOTS-1:0]                  slot_halt,
    input  logic      [NUM_SLOTS-1:0]                  slot_released,

    // RA2 report
    input  logic                       report_valid,
    input  logic        [COLLAR_W-1:0] report_mem,
    input  mem_status_e                report_status,
    output logic                       report_abort,

    // repair register file
    output logic                     rrf_req,
    output logic                     rrf_we,
    output logic      [COLLAR_W-1:0] rrf_addr,
    output rrf_word_t                rrf_wdata,
    input  logic                     rrf_gnt,
    input  logic                     rrf_rvalid,
    input  rrf_word_t                rrf_rdata,

    // spare use of every collar
    input spare_use_t [NUM_COLLARS-1:0] spare_use,

    // chain load
    output logic load_req,
    input  logic load_busy,
    input  logic load_done,
    input  logic load_error,
    input  logic load_repair_done,
    input  logic load_rrf_ready,

    // fuse controller
    output logic fuse_sense_start,
    output logic fuse_prog_start,
    output logic fuse_abort,
    input  logic fuse_busy,
    input  logic fuse_done,

    // diagnosis
    output logic diag_arm,
    output logic diag_resume,
    input  logic diag_stopped
);

  hmb_run_if run ();
  hmb_slot_if #(.NUM_SLOTS(NUM_SLOTS)) slot ();
  hmb_report_if report ();
  hmb_rrf_if rrf ();
  hmb_load_if load ();
  hmb_fuse_if fuse ();
  hmb_diag_if diag ();

  // run command and status
  assign run.cmd_valid       = run_cmd_valid;
  assign run.cmd             = run_cmd;
  assign run.enable          = run_enable;
  assign run.budget          = run_budget;
  assign run.abort_stop_en   = run_abort_stop_en;
  assign run.rrf_access      = run_rrf_access;
  assign run_busy            = run.busy;
  assign run_stopped         = run.stopped;
  assign run_done            = run.done;
  assign run_cmd_err         = run.cmd_err;
  assign run_weight_skip     = run.weight_skip;
  assign run_mem_status      = run.mem_status;
  assign run_cnt_pass        = run.cnt_pass;
  assign run_cnt_fail        = run.cnt_fail;
  assign run_cnt_repaired    = run.cnt_repaired;
  assign run_cnt_irreparable = run.cnt_irreparable;
  assign run_run_cycles      = run.run_cycles;

  // slots
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    assign slot_start[s]      = slot.start[s];
    assign slot_mem[s]        = slot.mem[s];
    assign slot_desc[s]       = slot.desc[s];
    assign slot_mode[s]       = slot.mode[s];
    assign slot_rows_avail[s] = slot.rows_avail[s];
    assign slot_cols_avail[s] = slot.cols_avail[s];
    assign slot.busy[s]       = slot_busy[s];
    assign slot.end_sent[s]   = slot_end_sent[s];
    assign slot.halt[s]       = slot_halt[s];
    assign slot.released[s]   = slot_released[s];
  end

  assign slot_abort         = slot.abort;
  assign slot_abort_stop_en = slot.abort_stop_en;

  // RA2 report
  assign report.valid       = report_valid;
  assign report.mem         = report_mem;
  assign report.status      = report_status;
  assign report_abort       = report.abort;

  // repair register file
  assign rrf_req            = rrf.req;
  assign rrf_we             = rrf.we;
  assign rrf_addr           = rrf.addr;
  assign rrf_wdata          = rrf.wdata;
  assign rrf.gnt            = rrf_gnt;
  assign rrf.rvalid         = rrf_rvalid;
  assign rrf.rdata          = rrf_rdata;

  // chain load
  assign load_req           = load.req;
  assign load.busy          = load_busy;
  assign load.done          = load_done;
  assign load.error         = load_error;
  assign load.repair_done   = load_repair_done;
  assign load.rrf_ready     = load_rrf_ready;

  // fuse controller
  assign fuse_sense_start   = fuse.sense_start;
  assign fuse_prog_start    = fuse.prog_start;
  assign fuse_abort         = fuse.abort;
  assign fuse.busy          = fuse_busy;
  assign fuse.done          = fuse_done;

  // diagnosis
  assign diag_arm           = diag.arm;
  assign diag_resume        = diag.resume;
  assign diag.stopped       = diag_stopped;

  hmb_sched #(
      .FAIL_LOG_EN(1'b1),
      .FUSE_EN    (1'b1)
  ) u_sched (
      .clk      (clk),
      .rst_n    (rst_n),
      .run      (run.sched),
      .slot     (slot.sched),
      .report   (report.sched),
      .rrf      (rrf.req_port),
      .load     (load.sched),
      .fuse     (fuse.sched),
      .diag     (diag.sched),
      .spare_use(spare_use)
  );

endmodule
