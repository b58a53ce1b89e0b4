// =============================================================================
// hmb_rrf_eqy.sv : flat-port repair register file for eqy proofs
// =============================================================================

module hmb_rrf_eqy
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 5
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic       [  NUM_PORTS-1:0]               req,
    input  logic       [  NUM_PORTS-1:0]               we,
    input  logic       [  NUM_PORTS-1:0][COLLAR_W-1:0] addr,
    input  rrf_word_t  [  NUM_PORTS-1:0]               wdata,
    output logic       [  NUM_PORTS-1:0]               gnt,
    output logic       [  NUM_PORTS-1:0]               rvalid,
    output rrf_word_t  [  NUM_PORTS-1:0]               rdata,
    output logic                                       rrf_ready,
    output spare_use_t [NUM_COLLARS-1:0]               spare_use
);

  hmb_rrf_if port[NUM_PORTS] ();
  hmb_load_if status ();

  // Ports in priority order
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port[p].req   = req[p];
    assign port[p].we    = we[p];
    assign port[p].addr  = addr[p];
    assign port[p].wdata = wdata[p];
    assign gnt[p]        = port[p].gnt;
    assign rvalid[p]     = port[p].rvalid;
    assign rdata[p]      = port[p].rdata;
  end

  assign rrf_ready = status.rrf_ready;

  hmb_rrf u_rrf (
      .clk      (clk),
      .rst_n    (rst_n),
      .fuse     (port[0]),
      .ra2      (port[1]),
      .rdist    (port[2]),
      .sched    (port[3]),
      .csr      (port[4]),
      .status   (status),
      .spare_use(spare_use)
  );

endmodule
