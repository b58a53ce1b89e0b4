// =============================================================================
// hmb_pnr_ra1.sv : plain-port layout wrapper of one RA1 slice
// =============================================================================

module hmb_pnr_ra1
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter int unsigned SLOT = 0
) (
    input logic clk,
    input logic rst_n,

    // slot
    input  logic                        start,
    input  logic      [   COLLAR_W-1:0] mem,
    input  desc_t                       desc,
    input  run_mode_e                   mode,
    input  logic      [SPARE_CNT_W-1:0] rows_avail,
    input  logic      [SPARE_CNT_W-1:0] cols_avail,
    input  logic                        abort_stop_en,
    output logic                        halt,

    // attributed fails
    input afail_t fail,

    // fault state
    output fault_state_t state,
    input  logic         take
);

  hmb_slot_if #(.NUM_SLOTS(NUM_SLOTS)) slot ();
  hmb_afail_if #(.NUM_SLOTS(NUM_SLOTS)) afail ();
  hmb_fault_if #(.NUM_SLOTS(NUM_SLOTS)) fault ();

  // Other slots' inputs are tied off and their outputs left open.
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    if (s == SLOT) begin : g_own
      assign slot.start[s]      = start;
      assign slot.mem[s]        = mem;
      assign slot.desc[s]       = desc;
      assign slot.mode[s]       = mode;
      assign slot.rows_avail[s] = rows_avail;
      assign slot.cols_avail[s] = cols_avail;
      assign afail.fail[s]      = fail;
      assign fault.take[s]      = take;
    end else begin : g_other
      assign slot.start[s]      = 1'b0;
      assign slot.mem[s]        = '0;
      assign slot.desc[s]       = '0;
      assign slot.mode[s]       = run_mode_e'('0);
      assign slot.rows_avail[s] = '0;
      assign slot.cols_avail[s] = '0;
      assign afail.fail[s]      = '0;
      assign fault.take[s]      = 1'b0;
    end
  end

  assign slot.abort_stop_en = abort_stop_en;
  assign halt               = slot.halt[SLOT];
  assign state              = fault.state[SLOT];

  hmb_ra1 #(
      .SLOT(SLOT)
  ) u_ra1 (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot.ra1),
      .afail(afail.dst),
      .fault(fault.ra1)
  );

endmodule
