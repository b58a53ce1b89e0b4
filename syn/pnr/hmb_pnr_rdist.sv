// =============================================================================
// hmb_pnr_rdist.sv : plain-port layout wrapper of the repair distribution
// =============================================================================

module hmb_pnr_rdist
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // chain load
    input  logic load_req,
    output logic load_busy,
    output logic load_done,
    output logic load_error,
    output logic load_repair_done,
    input  logic load_rrf_ready,

    // fuse controller
    input logic fuse_sensed,

    // repair register file
    output logic                     rrf_req,
    output logic                     rrf_we,
    output logic      [COLLAR_W-1:0] rrf_addr,
    output rrf_word_t                rrf_wdata,
    input  logic                     rrf_gnt,
    input  logic                     rrf_rvalid,
    input  rrf_word_t                rrf_rdata,

    // repair chains
    output logic [NUM_CHAINS-1:0] chain_shift,
    output logic [NUM_CHAINS-1:0] chain_head,
    input  logic [NUM_CHAINS-1:0] chain_tail,
    output logic                  repair_done
);

  hmb_load_if load ();
  hmb_fuse_if fuse ();
  hmb_rrf_if rrf ();
  hmb_chain_if chain ();

  // chain load
  assign load.req         = load_req;
  assign load_busy        = load.busy;
  assign load_done        = load.done;
  assign load_error       = load.error;
  assign load_repair_done = load.repair_done;
  assign load.rrf_ready   = load_rrf_ready;

  // fuse controller
  assign fuse.sensed      = fuse_sensed;

  // repair register file
  assign rrf_req          = rrf.req;
  assign rrf_we           = rrf.we;
  assign rrf_addr         = rrf.addr;
  assign rrf_wdata        = rrf.wdata;
  assign rrf.gnt          = rrf_gnt;
  assign rrf.rvalid       = rrf_rvalid;
  assign rrf.rdata        = rrf_rdata;

  // repair chains
  assign chain_shift      = chain.shift;
  assign chain_head       = chain.head;
  assign chain.tail       = chain_tail;
  assign repair_done      = chain.repair_done;

  hmb_rdist u_rdist (
      .clk  (clk),
      .rst_n(rst_n),
      .load (load.rdist),
      .fuse (fuse.rdist),
      .rrf  (rrf.req_port),
      .chain(chain.rdist)
  );

endmodule
