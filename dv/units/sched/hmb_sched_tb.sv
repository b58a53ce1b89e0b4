// =============================================================================
// hmb_sched_tb.sv : scheduler command and run time harness
// =============================================================================

module hmb_sched_tb
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter int unsigned CYCLE_W = 6
) (
    input logic clk,
    input logic rst_n,

    // command port
    input  logic        cmd_valid,
    input  logic [ 3:0] cmd,
    output logic        busy,
    output logic        done,
    output logic        cmd_err,
    output logic [31:0] run_cycles,

    // chain load
    output logic load_req,
    input  logic load_busy,
    input  logic load_done,
    input  logic rrf_ready,

    // fuse controller
    output logic sense_start,
    output logic prog_start,
    input  logic fuse_done,

    // slot starts and repair register file requests
    output logic slot_start,
    output logic rrf_req
);

  // ===========================================================================
  // Interfaces
  // ===========================================================================
  hmb_run_if run ();
  hmb_slot_if #(.NUM_SLOTS(NUM_SLOTS)) slot ();
  hmb_report_if report ();
  hmb_rrf_if rrf ();
  hmb_load_if load ();
  hmb_fuse_if fuse ();
  hmb_diag_if diag ();

  spare_use_t [NUM_COLLARS-1:0] spare_use;

  // ===========================================================================
  // Bench-driven inputs
  // ===========================================================================
  assign run.cmd_valid     = cmd_valid;
  assign run.cmd_open      = 1'b0;
  assign run.cmd           = opcode_e'(cmd);
  assign run.enable        = '0;
  assign run.budget        = '1;
  assign run.abort_stop_en = 1'b0;
  assign run.rrf_access    = 1'b0;

  assign load.busy         = load_busy;
  assign load.done         = load_done;
  assign load.error        = 1'b0;
  assign load.repair_done  = 1'b1;
  assign load.rrf_ready    = rrf_ready;

  assign fuse.busy         = 1'b0;
  assign fuse.done         = fuse_done;

  assign diag.stopped      = 1'b0;
  assign report.valid      = 1'b0;
  assign report.mem        = '0;
  assign report.status     = ST_NOT_TESTED;
  assign spare_use         = '0;

  logic [NUM_SLOTS-1:0] starts;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    assign slot.busy[s]     = 1'b0;
    assign slot.end_sent[s] = 1'b0;
    assign slot.halt[s]     = 1'b0;
    assign slot.released[s] = 1'b0;
    assign starts[s]        = slot.start[s];
  end

  // ===========================================================================
  // Repair register file responder
  // ===========================================================================
  // Every request is granted at once and read data of zero returns two
  // cycles after the grant, as the register file returns it.
  logic [1:0] read_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pipe <= '0;
    end else begin
      read_pipe <= {read_pipe[0], rrf.req && !rrf.we};
    end
  end

  assign rrf.gnt    = rrf.req;
  assign rrf.rvalid = read_pipe[1];
  assign rrf.rdata  = '0;

  // ===========================================================================
  // Unit under test
  // ===========================================================================
  hmb_sched #(
      .FAIL_LOG_EN(1'b1),
      .FUSE_EN    (1'b1),
      .CYCLE_W    (CYCLE_W)
  ) u_sched (
      .clk      (clk),
      .rst_n    (rst_n),
      .run      (run),
      .slot     (slot),
      .report   (report),
      .rrf      (rrf),
      .load     (load),
      .fuse     (fuse),
      .diag     (diag),
      .spare_use(spare_use)
  );

  // ===========================================================================
  // Observed outputs
  // ===========================================================================
  assign busy        = run.busy;
  assign done        = run.done;
  assign cmd_err     = run.cmd_err;
  assign run_cycles  = run.run_cycles;
  assign load_req    = load.req;
  assign sense_start = fuse.sense_start;
  assign prog_start  = fuse.prog_start;
  assign slot_start  = |starts;
  assign rrf_req     = rrf.req;

endmodule
