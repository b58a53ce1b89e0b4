// =============================================================================
// hmb_rdist_eqy.sv : flat-port repair distribution for eqy proofs
// =============================================================================

module hmb_rdist_eqy
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,

    // load handshake
    input  logic                            load_req,
    output logic                            load_busy,
    output logic                            load_done,
    output logic                            load_error,
    output logic                            load_repair_done,
    input  logic                            rrf_ready,
    input  logic                            fuse_sensed,

    // RRF port
    output logic                            rrf_req,
    output logic                            rrf_we,
    output logic       [COLLAR_W-1:0]       rrf_addr,
    output rrf_word_t                       rrf_wdata,
    input  logic                            rrf_gnt,
    input  logic                            rrf_rvalid,
    input  rrf_word_t                       rrf_rdata,

    // repair chains
    output logic       [NUM_CHAINS-1:0]     chain_shift,
    output logic       [NUM_CHAINS-1:0]     chain_head,
    input  logic       [NUM_CHAINS-1:0]     chain_tail,
    output logic                            chain_repair_done,

    // chain completion probe
    output logic       [NUM_CHAINS-1:0]     probe_done
);

  hmb_load_if load ();
  hmb_fuse_if fuse ();
  hmb_rrf_if rrf ();
  hmb_chain_if chain ();

  assign load.req          = load_req;
  assign load.rrf_ready    = rrf_ready;
  assign load_busy         = load.busy;
  assign load_done         = load.done;
  assign load_error        = load.error;
  assign load_repair_done  = load.repair_done;
  assign fuse.sensed       = fuse_sensed;

  assign rrf_req           = rrf.req;
  assign rrf_we            = rrf.we;
  assign rrf_addr          = rrf.addr;
  assign rrf_wdata         = rrf.wdata;
  assign rrf.gnt           = rrf_gnt;
  assign rrf.rvalid        = rrf_rvalid;
  assign rrf.rdata         = rrf_rdata;

  assign chain_shift       = chain.shift;
  assign chain_head        = chain.head;
  assign chain.tail        = chain_tail;
  assign chain_repair_done = chain.repair_done;

  // The completion flags are left unmatched, since a chain's finished pulse
  // reaches them outside a load. This probe shows them only during a load,
  // and it is matched, so the proof carries their equality from cycle to
  // cycle there.
  assign probe_done        = u_rdist.loading ? u_rdist.chain_done : '0;

  hmb_rdist u_rdist (
      .clk  (clk),
      .rst_n(rst_n),
      .load (load.rdist),
      .fuse (fuse.rdist),
      .rrf  (rrf.req_port),
      .chain(chain.rdist)
  );

endmodule
