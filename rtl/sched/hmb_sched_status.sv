// =============================================================================
// hmb_sched_status.sv : memory status array and result counters
// =============================================================================

module hmb_sched_status
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // whole-run clear
    input logic clear_all,

    // memory started
    input logic                start_valid,
    input logic [COLLAR_W-1:0] start_mem,
    input logic                start_retest,

    // first batch started together
    input logic                   batch_start,
    input logic [NUM_COLLARS-1:0] batch_mask,

    // memory over budget
    input logic                skip_valid,
    input logic [COLLAR_W-1:0] skip_mem,

    // final status from a report
    input logic                       report_valid,
    input logic        [COLLAR_W-1:0] report_mem,
    input mem_status_e                report_status,

    // repair withdrawn after an abort
    input logic                withdraw_valid,
    input logic [COLLAR_W-1:0] withdraw_mem,

    // aborted memories back to not tested
    input logic                   abort_clear,
    input logic [NUM_COLLARS-1:0] abort_mask,

    // results
    output logic [MAX_COLLARS-1:0][STATUS_W-1:0] mem_status,
    output logic [NUM_COLLARS-1:0]               testing,
    output logic                                 weight_skip,
    output logic [           15:0]               cnt_pass,
    output logic [           15:0]               cnt_fail,
    output logic [           15:0]               cnt_repaired,
    output logic [           15:0]               cnt_irreparable
);

  // ===========================================================================
  // Status array
  // ===========================================================================
  localparam int unsigned MEM_IDX_W = (NUM_COLLARS > 1) ? $clog2(NUM_COLLARS) : 1;

  mem_status_e [NUM_COLLARS-1:0] status;
  logic                          withdraw_repaired;

  // The first starts of a run fall in the acceptance cycle, so a start wins
  // over the clear.
  always_ff @(posedge clk) begin
    for (int mem = 0; mem < NUM_COLLARS; mem++) begin
      if (!rst_n) begin
        status[mem] <= ST_NOT_TESTED;
      end else if ((start_valid && (start_mem == COLLAR_W'(mem))) || (batch_start && batch_mask[mem])) begin
        status[mem] <= ST_TESTING;
      end else if (clear_all) begin
        status[mem] <= ST_NOT_TESTED;
      end else if (report_valid && (report_mem == COLLAR_W'(mem))) begin
        status[mem] <= report_status;
      end else if (skip_valid && (skip_mem == COLLAR_W'(mem))) begin
        status[mem] <= ST_SKIPPED;
      end else if (withdraw_valid && (withdraw_mem == COLLAR_W'(mem))) begin
        status[mem] <= ST_NOT_TESTED;
      end else if (abort_clear && abort_mask[mem]) begin
        status[mem] <= ST_NOT_TESTED;
      end
    end
  end

  always_comb begin
    mem_status = '0;
    for (int mem = 0; mem < NUM_COLLARS; mem++) begin
      mem_status[mem] = status[mem];
      testing[mem]    = (status[mem] == ST_TESTING);
    end
  end

  assign withdraw_repaired = withdraw_valid && (status[withdraw_mem[MEM_IDX_W-1:0]] == ST_REPAIRED);

  // ===========================================================================
  // Counters
  // ===========================================================================
  // A retest start and a withdrawal take a memory out of REPAIRED, so the
  // counters always equal the number of memories in each final status.
  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      cnt_pass        <= '0;
      cnt_fail        <= '0;
      cnt_repaired    <= '0;
      cnt_irreparable <= '0;
      weight_skip     <= 1'b0;
    end else begin
      cnt_pass <= cnt_pass + 16'(report_valid && (report_status == ST_PASS));
      cnt_fail <= cnt_fail + 16'(report_valid && (report_status == ST_FAIL));
      cnt_repaired    <= cnt_repaired + 16'(report_valid && (report_status == ST_REPAIRED))
                                      - 16'(start_valid && start_retest)
                                      - 16'(withdraw_repaired);
      cnt_irreparable <= cnt_irreparable + 16'(report_valid && (report_status == ST_IRREPARABLE));
      weight_skip <= skip_valid;
    end
  end

endmodule
