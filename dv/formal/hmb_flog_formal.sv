// =============================================================================
// hmb_flog_formal.sv : fail log count and write proof harness
// =============================================================================

module hmb_flog_formal
  import hmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // slot 0 and its fail word
    input logic                     start,
    input run_mode_e                mode,
    input logic      [COLLAR_W-1:0] mem,
    input afail_t                   fail,

    // scheduler and register file
    input logic                  arm,
    input logic                  resume,
    input logic [FLOG_CNT_W-1:0] stop_n,
    input logic                  rd_req,
    input logic [   FLOG_AW-1:0] rd_entry
);

  localparam int unsigned NUM_SLOTS = 8;
  localparam int unsigned DROP_W = 16;
  localparam int unsigned OFFERED_W = DROP_W + 2;

  // ===========================================================================
  // Design
  // ===========================================================================
  hmb_slot_if #(.NUM_SLOTS(NUM_SLOTS)) slot ();
  hmb_afail_if #(.NUM_SLOTS(NUM_SLOTS)) afail ();
  hmb_diag_if diag ();

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    if (s == 0) begin : g_diag
      assign slot.start[s] = start;
      assign slot.mode[s]  = mode;
      assign slot.mem[s]   = mem;
      assign afail.fail[s] = fail;
    end else begin : g_other
      assign slot.start[s] = 1'b0;
      assign slot.mode[s]  = run_mode_e'('0);
      assign slot.mem[s]   = '0;
      assign afail.fail[s] = '0;
    end
  end

  assign diag.arm      = arm;
  assign diag.resume   = resume;
  assign diag.stop_n   = stop_n;
  assign diag.rd_req   = rd_req;
  assign diag.rd_entry = rd_entry;

  hmb_flog u_flog (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot),
      .afail(afail),
      .diag (diag)
  );

  // ===========================================================================
  // Reference run and offered fails
  // ===========================================================================
  // The only initialized flop: it holds the proof's first step in reset.
  logic                  init_q = 1'b1;
  logic                  running_q;
  logic                  diag_start_q;
  logic                  clear;
  logic                  offer;
  logic [ OFFERED_W-1:0] offered_q;
  logic [FLOG_DEPTH-1:0] written_q;
  logic [  FLOG_DEPTH:0] below_count;

  assign clear = arm || resume;
  assign offer = running_q && fail.valid && !fail.last;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // An END in the cycle after a start belongs to the memory before, because
  // the new memory's own END needs a whole round trip.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q    <= 1'b0;
      diag_start_q <= 1'b0;
      offered_q    <= '0;
      written_q    <= '0;
    end else begin
      diag_start_q <= start && (mode == MODE_DIAG);
      if (start) begin
        running_q <= (mode == MODE_DIAG);
      end else if (fail.last && !diag_start_q) begin
        running_q <= 1'b0;
      end

      if (clear) begin
        offered_q <= '0;
        written_q <= '0;
      end else begin
        if (offer && offered_q != '1) begin
          offered_q <= offered_q + 1'b1;
        end
        if (u_flog.write_en) begin
          written_q[u_flog.count_q[FLOG_AW-1:0]] <= 1'b1;
        end
      end
    end
  end

  // Entries below COUNT, as a mask
  assign below_count = ((FLOG_DEPTH + 1)'(1) << diag.count) - 1'b1;

  // ===========================================================================
  // Environment
  // ===========================================================================
  // The scheduler never arms or resumes while a fail of the diagnosed memory
  // can arrive (hmb_flog_sva a_quiet_clear), and never starts a DIAG memory
  // in the cycle before an END reaches the log (a_start_apart_from_end).
  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (!(clear && offer));
      assume (!(diag_start_q && fail.last));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (rst_n) begin
      p_count_max : assert (diag.count <= (FLOG_AW + 1)'(FLOG_DEPTH));
      p_count_plus_dropped :
      assert (diag.dropped == '1 || offered_q == OFFERED_W'(diag.count) + OFFERED_W'(diag.dropped));
      p_write_once : assert (!(u_flog.write_en && written_q[u_flog.count_q[FLOG_AW-1:0]]));

      // induction strengthening
      p_written_below_count : assert (written_q == below_count[FLOG_DEPTH-1:0]);
      p_run_tracks : assert (running_q == u_flog.run_q);
    end
  end

endmodule
