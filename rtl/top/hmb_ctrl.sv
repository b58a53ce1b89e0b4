// =============================================================================
// hmb_ctrl.sv : shared test and repair controller
// =============================================================================

module hmb_ctrl
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter bit FAIL_LOG_EN = 1'b1,
    parameter bit FUSE_EN     = 1'b1,
    parameter bit TAP_EN      = 1'b1
) (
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

    // eFuse macro
    output logic [FUSE_AW-1:0] efuse_addr,
    output logic               efuse_sense,
    input  logic               efuse_rvalid,
    input  logic [       31:0] efuse_rdata,
    output logic               efuse_prog,
    output logic [        4:0] efuse_bit,

    // status
    output logic busy,
    output logic irq,

    // test bus and chains
    hmb_tbus_if.ctrl   lanes,
    hmb_chain_if.rdist chain
);

  // ===========================================================================
  // Internal buses
  // ===========================================================================
  hmb_reg_if apb_reg ();
  hmb_reg_if tap_reg ();
  hmb_run_if run ();
  hmb_uc_if uc ();
  hmb_slot_if #(.NUM_SLOTS(NUM_SLOTS)) slot ();
  hmb_afail_if #(.NUM_SLOTS(NUM_SLOTS)) afail ();
  hmb_fault_if #(.NUM_SLOTS(NUM_SLOTS)) fault ();
  hmb_report_if report ();
  hmb_load_if load ();
  hmb_rrf_if rrf_fuse ();
  hmb_rrf_if rrf_ra2 ();
  hmb_rrf_if rrf_dist ();
  hmb_rrf_if rrf_sched ();
  hmb_rrf_if rrf_csr ();

  spare_use_t [NUM_COLLARS-1:0] spare_use;
  hmb_fuse_if fuse ();
  hmb_diag_if diag ();

  // BUSY joins the scheduler's busy and the register file's held command,
  // both from flops, here between the units, so neither unit passes the
  // other's status from port to port.
  assign busy           = run.busy | run.cmd_open;

  // The scheduler prepares RRF words while idle, so a register port access
  // to the file must invalidate them.
  assign run.rrf_access = rrf_csr.req;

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

  if (TAP_EN) begin : g_tap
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
  end else begin : g_no_tap
    assign tap_reg.req   = 1'b0;
    assign tap_reg.write = 1'b0;
    assign tap_reg.addr  = '0;
    assign tap_reg.wdata = '0;
    assign tap_reg.wstrb = '0;
    assign tdo           = 1'b0;
    assign tdo_en        = 1'b0;
  end

  hmb_csr #(
      .FAIL_LOG_EN(FAIL_LOG_EN),
      .FUSE_EN    (FUSE_EN),
      .TAP_EN     (TAP_EN)
  ) u_csr (
      .clk    (clk),
      .rst_n  (rst_n),
      .apb    (apb_reg.slave),
      .tap    (tap_reg.slave),
      .run    (run.csr),
      .uc     (uc.csr),
      .rrf    (rrf_csr.req_port),
      .load   (load.mon),
      .tag_err(afail.err),
      .fuse   (fuse.csr),
      .diag   (diag.csr),
      .irq    (irq)
  );

  // ===========================================================================
  // Scheduler and slots
  // ===========================================================================
  hmb_sched #(
      .FAIL_LOG_EN(FAIL_LOG_EN),
      .FUSE_EN    (FUSE_EN)
  ) u_sched (
      .clk      (clk),
      .rst_n    (rst_n),
      .run      (run.sched),
      .slot     (slot.sched),
      .report   (report.sched),
      .rrf      (rrf_sched.req_port),
      .load     (load.sched),
      .fuse     (fuse.sched),
      .diag     (diag.sched),
      .spare_use(spare_use)
  );

  hmb_seq u_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .uc   (uc.seq),
      .slot (slot.seq),
      .lanes(lanes),
      .afail(afail.src),
      .diag (diag.seq)
  );

  // ===========================================================================
  // Fail log
  // ===========================================================================
  if (FAIL_LOG_EN) begin : g_flog
    hmb_flog u_flog (
        .clk  (clk),
        .rst_n(rst_n),
        .slot (slot.flog),
        .afail(afail.dst),
        .diag (diag.flog)
    );
  end else begin : g_no_flog
    logic unused_flog;

    assign unused_flog   = ^{diag.stop_n, diag.rd_req, diag.rd_entry};
    assign diag.stop     = 1'b0;
    assign diag.rd_valid = 1'b0;
    assign diag.rd_data  = '0;
    assign diag.count    = '0;
    assign diag.dropped  = '0;
  end

  // ===========================================================================
  // Redundancy analysis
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
      .rrf   (rrf_ra2.req_port)
  );

  // ===========================================================================
  // Repair storage and distribution
  // ===========================================================================
  hmb_rrf u_rrf (
      .clk      (clk),
      .rst_n    (rst_n),
      .fuse     (rrf_fuse.rrf),
      .ra2      (rrf_ra2.rrf),
      .rdist    (rrf_dist.rrf),
      .sched    (rrf_sched.rrf),
      .csr      (rrf_csr.rrf),
      .status   (load.rrf),
      .spare_use(spare_use)
  );

  hmb_rdist u_rdist (
      .clk  (clk),
      .rst_n(rst_n),
      .load (load.rdist),
      .fuse (fuse.rdist),
      .rrf  (rrf_dist.req_port),
      .chain(chain)
  );

  if (FUSE_EN) begin : g_fuse
    hmb_fuse u_fuse (
        .clk         (clk),
        .rst_n       (rst_n),
        .fuse        (fuse.fuse),
        .rrf         (rrf_fuse.req_port),
        .load        (load.mon),
        .efuse_addr  (efuse_addr),
        .efuse_sense (efuse_sense),
        .efuse_rvalid(efuse_rvalid),
        .efuse_rdata (efuse_rdata),
        .efuse_prog  (efuse_prog),
        .efuse_bit   (efuse_bit)
    );
  end else begin : g_no_fuse
    logic unused_fuse;

    assign unused_fuse    = ^{fuse.sense_start, fuse.prog_start, fuse.abort};
    assign fuse.busy      = 1'b0;
    assign fuse.done      = 1'b0;
    assign fuse.sensed    = 1'b1;
    assign fuse.err       = 1'b0;
    assign fuse.next_rec  = '0;
    assign fuse.bad_recs  = '0;
    assign rrf_fuse.req   = 1'b0;
    assign rrf_fuse.we    = 1'b0;
    assign rrf_fuse.addr  = '0;
    assign rrf_fuse.wdata = '0;
    assign efuse_addr     = '0;
    assign efuse_sense    = 1'b0;
    assign efuse_prog     = 1'b0;
    assign efuse_bit      = '0;
  end

endmodule
