// =============================================================================
// hmb_pnr_access.sv : plain-port layout wrapper of the access unit
// =============================================================================

module hmb_pnr_access
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    input  logic [REG_AW-1:0] paddr,
    input  logic [      31:0] pwdata,
    input  logic [       3:0] pstrb,
    input  logic [       2:0] pprot,
    output logic [      31:0] prdata,
    output logic              pready,
    output logic              pslverr,

    // IEEE 1149.1 TAP
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    // run command and status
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

    // microcode store
    output logic              uc_we,
    output logic [ELEM_W-1:0] uc_elem,
    output logic              uc_word,
    output logic [      31:0] uc_wdata,
    output logic [       3:0] uc_strb,
    input  logic [      31:0] uc_rdata,
    input  logic              uc_ready,
    input  logic              uc_ready_next,
    input  logic              uc_program_ok,

    // repair register file
    output logic                     rrf_req,
    output logic                     rrf_we,
    output logic      [COLLAR_W-1:0] rrf_addr,
    output rrf_word_t                rrf_wdata,
    input  logic                     rrf_gnt,
    input  logic                     rrf_rvalid,
    input  rrf_word_t                rrf_rdata,

    // chain load status
    input logic load_busy,
    input logic load_error,
    input logic load_repair_done,
    input logic load_rrf_ready,

    // tag history errors
    input logic [NUM_SLOTS-1:0] tag_err,

    // fuse controller status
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

    // status
    output logic irq
);

  hmb_reg_if apb_reg ();
  hmb_reg_if tap_reg ();
  hmb_run_if run ();
  hmb_uc_if uc ();
  hmb_rrf_if rrf ();
  hmb_load_if load ();
  hmb_afail_if #(.NUM_SLOTS(NUM_SLOTS)) afail ();
  hmb_fuse_if fuse ();
  hmb_diag_if diag ();

  // run command and status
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

  // microcode store
  assign uc_we               = uc.we;
  assign uc_elem             = uc.elem;
  assign uc_word             = uc.word;
  assign uc_wdata            = uc.wdata;
  assign uc_strb             = uc.strb;
  assign uc.rdata            = uc_rdata;
  assign uc.ready            = uc_ready;
  assign uc.ready_next       = uc_ready_next;
  assign uc.program_ok       = uc_program_ok;

  // repair register file
  assign rrf_req             = rrf.req;
  assign rrf_we              = rrf.we;
  assign rrf_addr            = rrf.addr;
  assign rrf_wdata           = rrf.wdata;
  assign rrf.gnt             = rrf_gnt;
  assign rrf.rvalid          = rrf_rvalid;
  assign rrf.rdata           = rrf_rdata;

  // chain load status
  assign load.busy           = load_busy;
  assign load.error          = load_error;
  assign load.repair_done    = load_repair_done;
  assign load.rrf_ready      = load_rrf_ready;

  // tag history errors
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    assign afail.tag_err[s] = tag_err[s];
  end

  // fuse controller status
  assign fuse.err      = fuse_err;
  assign fuse.next_rec = fuse_next_rec;
  assign fuse.bad_recs = fuse_bad_recs;

  // fail log
  assign diag_stop_n   = diag.stop_n;
  assign diag_rd_req   = diag.rd_req;
  assign diag_rd_entry = diag.rd_entry;
  assign diag.rd_valid = diag_rd_valid;
  assign diag.rd_data  = diag_rd_data;
  assign diag.count    = diag_count;
  assign diag.dropped  = diag_dropped;

  // ===========================================================================
  // Access unit
  // ===========================================================================
  hmb_apb u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .regs   (apb_reg.master)
  );

  hmb_tap u_tap (
      .clk   (clk),
      .rst_n (rst_n),
      .regs  (tap_reg.master),
      .tck   (tck),
      .trst_n(trst_n),
      .tms   (tms),
      .tdi   (tdi),
      .tdo   (tdo),
      .tdo_en(tdo_en)
  );

  hmb_csr #(
      .FAIL_LOG_EN(1'b1),
      .FUSE_EN    (1'b1),
      .TAP_EN     (1'b1)
  ) u_csr (
      .clk    (clk),
      .rst_n  (rst_n),
      .apb    (apb_reg.slave),
      .tap    (tap_reg.slave),
      .run    (run.csr),
      .uc     (uc.csr),
      .rrf    (rrf.req_port),
      .load   (load.mon),
      .tag_err(afail.err),
      .fuse   (fuse.csr),
      .diag   (diag.csr),
      .irq    (irq)
  );

endmodule
