// =============================================================================
// hmb_pnr_rrf.sv : plain-port layout wrapper of the repair register file
// =============================================================================

module hmb_pnr_rrf
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    localparam int unsigned RRF_PORTS = 5
) (
    input logic clk,
    input logic rst_n,

    // requester ports, highest priority first (fuse, RA2, distribution,
    // scheduler, register port)
    input  logic      [RRF_PORTS-1:0]               req,
    input  logic      [RRF_PORTS-1:0]               we,
    input  logic      [RRF_PORTS-1:0][COLLAR_W-1:0] addr,
    input  rrf_word_t [RRF_PORTS-1:0]               wdata,
    output logic      [RRF_PORTS-1:0]               gnt,
    output logic      [RRF_PORTS-1:0]               rvalid,
    output rrf_word_t [RRF_PORTS-1:0]               rdata,

    // clear pass status and spare use of every collar
    output logic                         rrf_ready,
    output spare_use_t [NUM_COLLARS-1:0] spare_use
);

  hmb_rrf_if fuse ();
  hmb_rrf_if ra2 ();
  hmb_rrf_if rdist ();
  hmb_rrf_if sched ();
  hmb_rrf_if csr ();
  hmb_load_if status ();

  // fuse port
  assign fuse.req    = req[0];
  assign fuse.we     = we[0];
  assign fuse.addr   = addr[0];
  assign fuse.wdata  = wdata[0];
  assign gnt[0]      = fuse.gnt;
  assign rvalid[0]   = fuse.rvalid;
  assign rdata[0]    = fuse.rdata;

  // RA2 port
  assign ra2.req     = req[1];
  assign ra2.we      = we[1];
  assign ra2.addr    = addr[1];
  assign ra2.wdata   = wdata[1];
  assign gnt[1]      = ra2.gnt;
  assign rvalid[1]   = ra2.rvalid;
  assign rdata[1]    = ra2.rdata;

  // distribution port
  assign rdist.req   = req[2];
  assign rdist.we    = we[2];
  assign rdist.addr  = addr[2];
  assign rdist.wdata = wdata[2];
  assign gnt[2]      = rdist.gnt;
  assign rvalid[2]   = rdist.rvalid;
  assign rdata[2]    = rdist.rdata;

  // scheduler port
  assign sched.req   = req[3];
  assign sched.we    = we[3];
  assign sched.addr  = addr[3];
  assign sched.wdata = wdata[3];
  assign gnt[3]      = sched.gnt;
  assign rvalid[3]   = sched.rvalid;
  assign rdata[3]    = sched.rdata;

  // register port
  assign csr.req     = req[4];
  assign csr.we      = we[4];
  assign csr.addr    = addr[4];
  assign csr.wdata   = wdata[4];
  assign gnt[4]      = csr.gnt;
  assign rvalid[4]   = csr.rvalid;
  assign rdata[4]    = csr.rdata;

  assign rrf_ready   = status.rrf_ready;

  hmb_rrf u_rrf (
      .clk      (clk),
      .rst_n    (rst_n),
      .fuse     (fuse.rrf),
      .ra2      (ra2.rrf),
      .rdist    (rdist.rrf),
      .sched    (sched.rrf),
      .csr      (csr.rrf),
      .status   (status.rrf),
      .spare_use(spare_use)
  );

endmodule
