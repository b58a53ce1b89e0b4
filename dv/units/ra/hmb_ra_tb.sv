// =============================================================================
// hmb_ra_tb.sv : RA1 slices and RA2 solver unit harness
// =============================================================================

module hmb_ra_tb
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter int unsigned AFAIL_W = $bits(afail_t),
    parameter int unsigned RD_MAX  = 8
) (
    input logic clk,
    input logic rst_n,

    // scheduler side
    input  logic [            NUM_SLOTS-1:0] start,
    input  logic [   NUM_SLOTS*COLLAR_W-1:0] mem,
    input  logic [          NUM_SLOTS*2-1:0] mode,
    input  logic [NUM_SLOTS*SPARE_CNT_W-1:0] rows_avail,
    input  logic [NUM_SLOTS*SPARE_CNT_W-1:0] cols_avail,
    input  logic                             sched_abort,
    input  logic                             abort_stop_en,
    output logic [            NUM_SLOTS-1:0] released,
    output logic [            NUM_SLOTS-1:0] halt,

    // attributed fails
    input logic [NUM_SLOTS*AFAIL_W-1:0] fails,

    // report
    input  logic                report_abort,
    output logic                report_valid,
    output logic [COLLAR_W-1:0] report_mem,
    output logic [STATUS_W-1:0] report_status,

    // repair register file responder
    input  logic                rrf_stall,
    input  logic [         2:0] rrf_rd_lat,
    input  logic                bd_we,
    input  logic [COLLAR_W-1:0] bd_addr,
    input  logic [   RRF_W-1:0] bd_wdata,
    output logic [   RRF_W-1:0] bd_rdata,
    output logic                rrf_req,
    output logic                rrf_gnt,
    output logic                rrf_we,
    output logic [COLLAR_W-1:0] rrf_addr,
    output logic [   RRF_W-1:0] rrf_wdata,
    output logic                rrf_rvalid
);

  // ===========================================================================
  // Interfaces as in the controller
  // ===========================================================================
  hmb_slot_if #(.NUM_SLOTS(NUM_SLOTS)) slot ();
  hmb_afail_if #(.NUM_SLOTS(NUM_SLOTS)) afail ();
  hmb_fault_if #(.NUM_SLOTS(NUM_SLOTS)) fault ();
  hmb_report_if report ();
  hmb_rrf_if rrf ();

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    assign slot.start[s]      = start[s];
    assign slot.mem[s]        = mem[s*COLLAR_W+:COLLAR_W];
    assign slot.desc[s]       = desc_of(mem[s*COLLAR_W+:COLLAR_W]);
    assign slot.mode[s]       = run_mode_e'(mode[s*2+:2]);
    assign slot.rows_avail[s] = rows_avail[s*SPARE_CNT_W+:SPARE_CNT_W];
    assign slot.cols_avail[s] = cols_avail[s*SPARE_CNT_W+:SPARE_CNT_W];
    assign slot.busy[s]       = 1'b0;
    assign slot.end_sent[s]   = 1'b0;
    assign afail.fail[s]      = afail_t'(fails[s*AFAIL_W+:AFAIL_W]);
    assign afail.tag_err[s]   = 1'b0;
    assign released[s]        = slot.released[s];
    assign halt[s]            = slot.halt[s];
  end

  assign slot.abort         = sched_abort;
  assign slot.abort_stop_en = abort_stop_en;

  // ===========================================================================
  // Units under test
  // ===========================================================================
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_ra1
    hmb_ra1 #(
        .SLOT(s)
    ) u_ra1 (
        .clk  (clk),
        .rst_n(rst_n),
        .slot (slot.ra1),
        .afail(afail.dst),
        .fault(fault.ra1)
    );
  end

  hmb_ra2 u_ra2 (
      .clk   (clk),
      .rst_n (rst_n),
      .slot  (slot.ra2),
      .fault (fault.ra2),
      .report(report.ra2),
      .rrf   (rrf.req_port)
  );

  assign report_valid  = report.valid;
  assign report_mem    = report.mem;
  assign report_status = report.status;
  assign report.abort  = report_abort;

  // ===========================================================================
  // Repair register file responder
  // ===========================================================================
  // Grants are combinational on req, as in the file's arbiter. The stall input
  // stands for higher-priority ports holding the RAM.
  rrf_word_t              words     [MAX_COLLARS];
  logic      [RD_MAX-1:0] read_pipe;
  rrf_word_t              data_pipe [     RD_MAX];

  assign rrf.gnt    = rrf.req && !rrf_stall && rst_n;
  assign rrf.rvalid = read_pipe[rrf_rd_lat-3'd1];
  assign rrf.rdata  = rrf.rvalid ? data_pipe[rrf_rd_lat-3'd1] : ~data_pipe[rrf_rd_lat-3'd1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pipe <= '0;
    end else begin
      read_pipe <= {read_pipe[RD_MAX-2:0], rrf.gnt && !rrf.we};
    end
  end

  always_ff @(posedge clk) begin
    data_pipe[0] <= words[rrf.addr];
    for (int i = 1; i < RD_MAX; i++) begin
      data_pipe[i] <= data_pipe[i-1];
    end
  end

  // The bench preloads only words of memories that are not in flight.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < MAX_COLLARS; i++) begin
        words[i] <= '0;
      end
    end else begin
      if (bd_we) begin
        words[bd_addr] <= bd_wdata;
      end
      if (rrf.gnt && rrf.we) begin
        words[rrf.addr] <= rrf.wdata;
      end
    end
  end

  assign bd_rdata   = words[bd_addr];
  assign rrf_req    = rrf.req;
  assign rrf_gnt    = rrf.gnt;
  assign rrf_we     = rrf.we;
  assign rrf_addr   = rrf.addr;
  assign rrf_wdata  = rrf.wdata;
  assign rrf_rvalid = rrf.rvalid;

endmodule
