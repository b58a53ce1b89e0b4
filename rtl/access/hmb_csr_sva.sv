// =============================================================================
// hmb_csr_sva.sv : register file arbitration and port checks
// =============================================================================

module hmb_csr_sva
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register bus slaves
    input logic apb_req,
    input logic apb_ack,
    input logic tap_req,
    input logic tap_ack,

    // controller
    input logic                        cmd_valid,
    input logic                        cmd_wait,
    input logic                        uc_ready,
    input logic                        busy,
    input logic      [MAX_COLLARS-1:0] enable,
    input logic                        uc_we,
    input logic      [     ELEM_W-1:0] uc_elem,
    input logic                        uc_word,
    input logic                        take,
    input logic                        uc_read,
    input logic                        uc_read_q,
    input logic                        uc_done,
    input logic                        rrf_req,
    input logic                        rrf_we,
    input logic      [   COLLAR_W-1:0] rrf_addr,
    input rrf_word_t                   rrf_wdata,
    input logic                        rrf_gnt,
    input logic                        rrf_rvalid,
    input logic                        rrf_busy,
    input logic                        rrf_refused,

    // fail log reads
    input logic flog_wait,
    input logic flog_rd_req,
    input logic flog_rd_valid
);

  localparam int unsigned ABSENT = MAX_COLLARS - NUM_COLLARS;
  localparam logic [MAX_COLLARS-1:0] COLLAR_MASK = {MAX_COLLARS{1'b1}} >> ABSENT;

  default clocking cb @(posedge clk);
  endclocking

  // The checks wait for the first reset. An initial block gives the flag its
  // start value, because a random power-up 1 would enable them before it.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= reset_seen | ~rst_n;

  default disable iff (!rst_n || !reset_seen);

  // ===========================================================================
  // Arbitration
  // ===========================================================================
  a_one_ack :
  assert property (!(apb_ack && tap_ack));

  a_apb_ack_req :
  assert property (apb_ack |-> apb_req);

  a_tap_ack_req :
  assert property (tap_ack |-> tap_req);

  // APB wins a tie and the TAP is answered in the following cycle
  a_tap_after_apb :
  assert property (apb_ack && tap_req |-> !tap_ack);

  // ===========================================================================
  // Controller ports
  // ===========================================================================
  a_cmd_pulse :
  assert property (cmd_valid |=> !cmd_valid);

  a_uc_idle :
  assert property (uc_we |-> !busy && !cmd_wait && !cmd_valid);

  // a command reaches the scheduler only on current sequencer tables
  a_cmd_ready :
  assert property (cmd_valid |-> uc_ready);

  a_cmd_wait_not_valid :
  assert property (!(cmd_wait && cmd_valid));

  a_enable_range :
  assert property ((enable & ~COLLAR_MASK) == '0);

  a_rrf_req_held :
  assert property (rrf_req && !rrf_gnt |=> rrf_req && $stable({rrf_we, rrf_addr, rrf_wdata}));

  a_rrf_gnt_req :
  assert property (rrf_gnt |-> rrf_req);

  a_rrf_rvalid_expected :
  assert property (rrf_rvalid |-> rrf_busy && !rrf_req);

  // ===========================================================================
  // RRF_CMD writes within the memory
  // ===========================================================================
  // A refused command ends the access without a request, and no request
  // names a collar beyond the build. The file takes only the low ID bits, so
  // an absent collar is checked here by its full ID before the descriptor
  // of zero size can pass an empty word.
  function automatic logic word_in_memory(input logic [COLLAR_W-1:0] collar, input rrf_word_t word);
    word_in_memory = int'(collar) < NUM_COLLARS;
    for (int s = 0; s < SPARE_ROWS; s++) begin
      if (word.row[s].valid && int'(word.row[s].addr) >= int'(desc_of(collar).rows)) begin
        word_in_memory = 1'b0;
      end
    end
    for (int s = 0; s < SPARE_COLS; s++) begin
      if (word.col[s].valid && int'(word.col[s].addr) >= int'(desc_of(collar).width)) begin
        word_in_memory = 1'b0;
      end
    end
  endfunction

  a_rrf_write_in_memory :
  assert property (rrf_req && rrf_we |-> word_in_memory(rrf_addr, rrf_wdata));

  a_rrf_req_present :
  assert property (rrf_req |-> int'(rrf_addr) < NUM_COLLARS);

  a_rrf_refused_no_request :
  assert property (rrf_refused |=> !rrf_req && !rrf_busy);

  // ===========================================================================
  // Fail log reads
  // ===========================================================================
  // one read out at a time, and no answer on either bus until it returns
  a_flog_req_waits :
  assert property (flog_rd_req |-> flog_wait);

  a_flog_valid_expected :
  assert property (flog_rd_valid |-> flog_wait);

  a_flog_no_ack :
  assert property (flog_wait |-> !apb_ack && !tap_ack);

  a_flog_answered :
  assert property (flog_wait && flog_rd_valid |=> apb_ack || tap_ack);

  // ===========================================================================
  // Microcode reads
  // ===========================================================================
  // The address is held while the sequencer registers the readback, and the
  // read is answered exactly three cycles after it is taken.
  a_uc_read_sequence :
  assert property (uc_read |=> uc_read_q ##1 uc_done ##1 (apb_ack || tap_ack));

  a_uc_read_held :
  assert property (uc_read_q |=> $stable({uc_elem, uc_word}));

  a_uc_one_request :
  assert property (!(uc_we && uc_read_q));

  a_uc_no_ack :
  assert property (uc_read_q || uc_done |-> !apb_ack && !tap_ack);

  a_uc_no_take :
  assert property (uc_read_q || uc_done |-> !take);

endmodule

bind hmb_csr hmb_csr_sva u_csr_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .apb_req      (apb.req),
    .apb_ack      (apb.ack),
    .tap_req      (tap.req),
    .tap_ack      (tap.ack),
    .cmd_valid    (run.cmd_valid),
    .cmd_wait     (cmd_wait_q),
    .uc_ready     (uc.ready),
    .busy         (run.busy),
    .enable       (run.enable),
    .uc_we        (uc.we),
    .uc_elem      (uc.elem),
    .uc_word      (uc.word),
    .take         (take),
    .uc_read      (uc_read),
    .uc_read_q    (uc_reading),
    .uc_done      (uc_done),
    .rrf_req      (rrf.req),
    .rrf_we       (rrf.we),
    .rrf_addr     (rrf.addr),
    .rrf_wdata    (rrf.wdata),
    .rrf_gnt      (rrf.gnt),
    .rrf_rvalid   (rrf.rvalid),
    .rrf_busy     (rrf_busy),
    .rrf_refused  (rrf_refused),
    .flog_wait    (flog_wait),
    .flog_rd_req  (diag.rd_req),
    .flog_rd_valid(diag.rd_valid)
);
