// =============================================================================
// hmb_csr_eqy.sv : flat-port register file for eqy proofs
// =============================================================================

module hmb_csr_eqy
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register buses
    input  logic              apb_req,
    input  logic              apb_write,
    input  logic [REG_AW-1:0] apb_addr,
    input  logic [      31:0] apb_wdata,
    input  logic [       3:0] apb_wstrb,
    output logic              apb_ack,
    output logic [      31:0] apb_rdata,
    output logic              apb_err,
    input  logic              tap_req,
    input  logic              tap_write,
    input  logic [REG_AW-1:0] tap_addr,
    input  logic [      31:0] tap_wdata,
    input  logic [       3:0] tap_wstrb,
    output logic              tap_ack,
    output logic [      31:0] tap_rdata,
    output logic              tap_err,

    // run control
    output logic                                    run_cmd_valid,
    output logic                                    run_cmd_open,
    output opcode_e                                 run_cmd,
    output logic    [MAX_COLLARS-1:0]               run_enable,
    output logic    [   BUDGET_W-1:0]               run_budget,
    output logic                                    run_abort_stop_en,
    input  logic                                    run_busy,
    input  logic                                    run_stopped,
    input  logic                                    run_done,
    input  logic                                    run_cmd_err,
    input  logic                                    run_weight_skip,
    input  logic    [MAX_COLLARS-1:0][STATUS_W-1:0] run_mem_status,
    input  logic    [           15:0]               run_cnt_pass,
    input  logic    [           15:0]               run_cnt_fail,
    input  logic    [           15:0]               run_cnt_repaired,
    input  logic    [           15:0]               run_cnt_irreparable,
    input  logic    [           31:0]               run_run_cycles,

    // microcode store, with the store words read back as free inputs
    output logic                       uc_we,
    output logic [   ELEM_W-1:0]       uc_elem,
    output logic                       uc_word,
    output logic [         31:0]       uc_wdata,
    output logic [          3:0]       uc_strb,
    input  logic                       uc_ready,
    input  logic                       uc_ready_next,
    input  logic                       uc_program_ok,
    input  logic [NUM_ELEMS-1:0][31:0] store_ctrl,
    input  logic [NUM_ELEMS-1:0][31:0] store_ops,

    // repair register file port
    output logic                     rrf_req,
    output logic                     rrf_we,
    output logic      [COLLAR_W-1:0] rrf_addr,
    output rrf_word_t                rrf_wdata,
    input  logic                     rrf_gnt,
    input  logic                     rrf_rvalid,
    input  rrf_word_t                rrf_rdata,

    // status inputs
    input logic                  load_busy,
    input logic                  load_error,
    input logic                  load_repair_done,
    input logic                  load_rrf_ready,
    input logic [ NUM_SLOTS-1:0] tag_err,
    input logic                  fuse_err,
    input logic [FUSE_CNT_W-1:0] fuse_next_rec,
    input logic [FUSE_CNT_W-1:0] fuse_bad_recs,

    // fail log
    output logic        [FLOG_CNT_W-1:0] diag_stop_n,
    output logic                         diag_rd_req,
    output logic        [   FLOG_AW-1:0] diag_rd_entry,
    input  logic                         diag_rd_valid,
    input  flog_entry_t                  diag_rd_data,
    input  logic        [     FLOG_AW:0] diag_count,
    input  logic        [          15:0] diag_dropped,

    output logic irq,

    // word select of a read in flight, BUSY of a held command
    output logic probe_read_word,
    output logic probe_held_busy
);

  hmb_reg_if apb ();
  hmb_reg_if tap ();
  hmb_run_if run ();
  hmb_uc_if uc ();
  hmb_rrf_if rrf ();
  hmb_load_if load ();
  hmb_afail_if #(.NUM_SLOTS(NUM_SLOTS)) tag ();
  hmb_fuse_if fuse ();
  hmb_diag_if diag ();

  // ===========================================================================
  // Ports
  // ===========================================================================
  assign apb.req             = apb_req;
  assign apb.write           = apb_write;
  assign apb.addr            = apb_addr;
  assign apb.wdata           = apb_wdata;
  assign apb.wstrb           = apb_wstrb;
  assign apb_ack             = apb.ack;
  assign apb_rdata           = apb.rdata;
  assign apb_err             = apb.err;
  assign tap.req             = tap_req;
  assign tap.write           = tap_write;
  assign tap.addr            = tap_addr;
  assign tap.wdata           = tap_wdata;
  assign tap.wstrb           = tap_wstrb;
  assign tap_ack             = tap.ack;
  assign tap_rdata           = tap.rdata;
  assign tap_err             = tap.err;

  assign run_cmd_valid       = run.cmd_valid;
  assign run_cmd_open        = run.cmd_open;
  assign run_cmd             = run.cmd;
  assign run_enable          = run.enable;
  assign run_budget          = run.budget;
  assign run_abort_stop_en   = run.abort_stop_en;
  assign run.busy            = run_busy;
  assign run.stopped         = run_stopped;
  assign run.done            = run_done;
  assign run.cmd_err         = run_cmd_err;
  assign run.weight_skip     = run_weight_skip;
  assign run.mem_status      = run_mem_status;
  assign run.cnt_pass        = run_cnt_pass;
  assign run.cnt_fail        = run_cnt_fail;
  assign run.cnt_repaired    = run_cnt_repaired;
  assign run.cnt_irreparable = run_cnt_irreparable;
  assign run.run_cycles      = run_run_cycles;

  assign rrf_req             = rrf.req;
  assign rrf_we              = rrf.we;
  assign rrf_addr            = rrf.addr;
  assign rrf_wdata           = rrf.wdata;
  assign rrf.gnt             = rrf_gnt;
  assign rrf.rvalid          = rrf_rvalid;
  assign rrf.rdata           = rrf_rdata;

  assign load.busy           = load_busy;
  assign load.error          = load_error;
  assign load.repair_done    = load_repair_done;
  assign load.rrf_ready      = load_rrf_ready;
  assign fuse.err            = fuse_err;
  assign fuse.next_rec       = fuse_next_rec;
  assign fuse.bad_recs       = fuse_bad_recs;

  assign diag_stop_n         = diag.stop_n;
  assign diag_rd_req         = diag.rd_req;
  assign diag_rd_entry       = diag.rd_entry;
  assign diag.rd_valid       = diag_rd_valid;
  assign diag.rd_data        = diag_rd_data;
  assign diag.count          = diag_count;
  assign diag.dropped        = diag_dropped;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    assign tag.tag_err[s] = tag_err[s];
  end

  // ===========================================================================
  // Microcode store
  // ===========================================================================
  // The sequencer takes the word select only with a write, and in its
  // readback register, which it loads from the store in every cycle (as in
  // hmb_seq.sv). The register file samples that register two cycles after it
  // takes a read. The select is therefore compared only with a write, and
  // the readback register is repeated here on free store words. The select
  // of a read in flight is brought out as a probe, and the select itself,
  // the store word and the readback register stay unmatched.
  logic [31:0] store_word;
  logic [31:0] readback_q;

  assign store_word = uc.word ? store_ctrl[uc.elem] : store_ops[uc.elem];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      readback_q <= '0;
    end else begin
      readback_q <= store_word;
    end
  end

  assign uc.rdata        = readback_q;
  assign uc.ready        = uc_ready;
  assign uc.ready_next   = uc_ready_next;
  assign uc.program_ok   = uc_program_ok;
  assign uc_we           = uc.we;
  assign uc_elem         = uc.elem;
  assign uc_word         = uc.we ? uc.word : 1'b0;
  assign uc_wdata        = uc.wdata;
  assign uc_strb         = uc.strb;
  assign probe_read_word = u_csr.uc_reading ? uc.word : 1'b0;

  // ===========================================================================
  // Held command
  // ===========================================================================
  // The BUSY sampled with a command write counts only while the command
  // waits for the sequencer, so it is brought out as a probe for that time
  // and the register itself stays unmatched.
  assign probe_held_busy = u_csr.cmd_wait_q ? u_csr.cmd_busy_q : 1'b0;

  hmb_csr #(
      .FAIL_LOG_EN(1'b1),
      .FUSE_EN    (1'b1),
      .TAP_EN     (1'b1)
  ) u_csr (
      .clk    (clk),
      .rst_n  (rst_n),
      .apb    (apb.slave),
      .tap    (tap.slave),
      .run    (run.csr),
      .uc     (uc.csr),
      .rrf    (rrf.req_port),
      .load   (load.mon),
      .tag_err(tag.err),
      .fuse   (fuse.csr),
      .diag   (diag.csr),
      .irq    (irq)
  );

endmodule
