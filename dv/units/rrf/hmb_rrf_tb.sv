// =============================================================================
// hmb_rrf_tb.sv : repair register file, fuse and distribution harness
// =============================================================================

module hmb_rrf_tb
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter int unsigned EFUSE_SENSE_LAT = 2,
    parameter int unsigned CHAIN_MAX       = 256
) (
    input logic clk,
    input logic rst_n,

    // RA2, scheduler and register requesters
    input logic                ra2_req,
    input logic                ra2_we,
    input logic [COLLAR_W-1:0] ra2_addr,
    input logic [   RRF_W-1:0] ra2_wdata,
    input logic                sched_req,
    input logic                sched_we,
    input logic [COLLAR_W-1:0] sched_addr,
    input logic [   RRF_W-1:0] sched_wdata,
    input logic                csr_req,
    input logic                csr_we,
    input logic [COLLAR_W-1:0] csr_addr,
    input logic [   RRF_W-1:0] csr_wdata,

    // every port, fuse, ra2, rdist, sched, csr from bit 0
    output logic [           4:0] req_vec,
    output logic [           4:0] gnt_vec,
    output logic [           4:0] rvalid_vec,
    output logic [           4:0] we_vec,
    output logic [5*COLLAR_W-1:0] addr_vec,
    output logic [     RRF_W-1:0] fuse_wdata,
    output logic [     RRF_W-1:0] fuse_rdata,
    output logic [     RRF_W-1:0] ra2_rdata,
    output logic [     RRF_W-1:0] rdist_rdata,
    output logic [     RRF_W-1:0] sched_rdata,
    output logic [     RRF_W-1:0] csr_rdata,

    // fuse controller commands and status
    input  logic                  sense_start,
    input  logic                  prog_start,
    input  logic                  fuse_abort,
    output logic                  fuse_busy,
    output logic                  fuse_done,
    output logic                  fuse_sensed,
    output logic                  fuse_err,
    output logic [FUSE_CNT_W-1:0] next_rec,
    output logic [FUSE_CNT_W-1:0] bad_recs,

    // chain load
    input  logic                            load_req,
    output logic                            load_busy,
    output logic                            load_done,
    output logic                            load_error,
    output logic                            repair_done,
    output logic                            rrf_ready,
    output logic [          NUM_CHAINS-1:0] chain_shift,
    output logic [NUM_CHAINS*CHAIN_MAX-1:0] chain_state,
    output logic                            chain_repair_done,

    // eFuse macro pins, preload and counters
    output logic [FUSE_AW-1:0] efuse_addr,
    output logic               efuse_sense,
    output logic               efuse_rvalid,
    output logic               efuse_prog,
    output logic [        4:0] efuse_bit,
    input  logic               efuse_preload_we,
    input  logic               efuse_preload_stuck,
    input  logic [FUSE_AW-1:0] efuse_preload_addr,
    input  logic [       31:0] efuse_preload_data,
    input  logic [FUSE_AW-1:0] efuse_peek_addr,
    output logic [       31:0] efuse_peek_data,
    output logic [       31:0] efuse_peek_stuck,
    output logic [        7:0] efuse_errors,
    output logic [        7:0] efuse_shorts,
    output logic [       15:0] efuse_blows,
    output logic [        7:0] sense_latency
);

  // ===========================================================================
  // Interfaces
  // ===========================================================================
  hmb_rrf_if fuse_port ();
  hmb_rrf_if ra2_port ();
  hmb_rrf_if rdist_port ();
  hmb_rrf_if sched_port ();
  hmb_rrf_if csr_port ();
  hmb_load_if load ();
  hmb_fuse_if fuse ();
  hmb_chain_if chain ();

  logic [31:0] efuse_rdata;

  // ===========================================================================
  // Requesters driven by the bench
  // ===========================================================================
  assign ra2_port.req = ra2_req;
  assign ra2_port.we = ra2_we;
  assign ra2_port.addr = ra2_addr;
  assign ra2_port.wdata = rrf_word_t'(ra2_wdata);
  assign sched_port.req = sched_req;
  assign sched_port.we = sched_we;
  assign sched_port.addr = sched_addr;
  assign sched_port.wdata = rrf_word_t'(sched_wdata);
  assign csr_port.req = csr_req;
  assign csr_port.we = csr_we;
  assign csr_port.addr = csr_addr;
  assign csr_port.wdata = rrf_word_t'(csr_wdata);

  assign load.req = load_req;
  assign fuse.sense_start = sense_start;
  assign fuse.prog_start = prog_start;
  assign fuse.abort = fuse_abort;

  // ===========================================================================
  // Port monitors
  // ===========================================================================
  assign req_vec = {csr_port.req, sched_port.req, rdist_port.req, ra2_port.req, fuse_port.req};
  assign gnt_vec = {csr_port.gnt, sched_port.gnt, rdist_port.gnt, ra2_port.gnt, fuse_port.gnt};
  assign rvalid_vec = {
    csr_port.rvalid, sched_port.rvalid, rdist_port.rvalid, ra2_port.rvalid, fuse_port.rvalid
  };
  assign we_vec = {csr_port.we, sched_port.we, rdist_port.we, ra2_port.we, fuse_port.we};
  assign addr_vec = {
    csr_port.addr, sched_port.addr, rdist_port.addr, ra2_port.addr, fuse_port.addr
  };

  assign fuse_wdata = fuse_port.wdata;
  assign fuse_rdata = fuse_port.rdata;
  assign ra2_rdata = ra2_port.rdata;
  assign rdist_rdata = rdist_port.rdata;
  assign sched_rdata = sched_port.rdata;
  assign csr_rdata = csr_port.rdata;

  assign sense_latency = 8'(u_efuse.lat);

  assign fuse_busy = fuse.busy;
  assign fuse_done = fuse.done;
  assign fuse_sensed = fuse.sensed;
  assign fuse_err = fuse.err;
  assign next_rec = fuse.next_rec;
  assign bad_recs = fuse.bad_recs;

  assign load_busy = load.busy;
  assign load_done = load.done;
  assign load_error = load.error;
  assign repair_done = load.repair_done;
  assign rrf_ready = load.rrf_ready;
  assign chain_shift = chain.shift;
  assign chain_repair_done = chain.repair_done;

  // spare use table, checked by the bound assertions
  spare_use_t [NUM_COLLARS-1:0] spare_use;

  // ===========================================================================
  // Units under test
  // ===========================================================================
  hmb_rrf u_rrf (
      .clk   (clk),
      .rst_n (rst_n),
      .fuse  (fuse_port),
      .ra2   (ra2_port),
      .rdist (rdist_port),
      .sched (sched_port),
      .csr      (csr_port),
      .status   (load),
      .spare_use(spare_use)
  );

  hmb_fuse u_fuse (
      .clk         (clk),
      .rst_n       (rst_n),
      .fuse        (fuse),
      .rrf         (fuse_port),
      .load        (load),
      .efuse_addr  (efuse_addr),
      .efuse_sense (efuse_sense),
      .efuse_rvalid(efuse_rvalid),
      .efuse_rdata (efuse_rdata),
      .efuse_prog  (efuse_prog),
      .efuse_bit   (efuse_bit)
  );

  hmb_rdist u_rdist (
      .clk  (clk),
      .rst_n(rst_n),
      .load (load),
      .fuse (fuse),
      .rrf  (rdist_port),
      .chain(chain)
  );

  // ===========================================================================
  // eFuse macro
  // ===========================================================================
  hmb_efuse_model #(
      .RECORDS  (FUSE_RECORDS),
      .ADDR_W   (FUSE_AW),
      .SENSE_LAT(EFUSE_SENSE_LAT)
  ) u_efuse (
      .clk          (clk),
      .addr         (efuse_addr),
      .sense        (efuse_sense),
      .rvalid       (efuse_rvalid),
      .rdata        (efuse_rdata),
      .prog         (efuse_prog),
      .prog_bit     (efuse_bit),
      .preload_we   (efuse_preload_we),
      .preload_stuck(efuse_preload_stuck),
      .preload_addr (efuse_preload_addr),
      .preload_data (efuse_preload_data),
      .peek_addr    (efuse_peek_addr),
      .peek_data    (efuse_peek_data),
      .peek_stuck   (efuse_peek_stuck),
      .error_count  (efuse_errors),
      .short_count  (efuse_shorts),
      .blow_count   (efuse_blows)
  );

  // ===========================================================================
  // Repair chains
  // ===========================================================================
  // Each chain is one shift register of its total image length, with bit 0
  // next to the tail, as the collars in ascending ID order present it. The
  // collars clear their repair registers on rst_n, and so does the model.
  for (genvar k = 0; k < NUM_CHAINS; k++) begin : g_chain
    localparam int unsigned LEN = CHAIN_LEN[k];

    if (LEN == 0) begin : g_empty
      assign chain.tail[k] = chain.head[k];
      assign chain_state[k*CHAIN_MAX+:CHAIN_MAX] = '0;
    end else begin : g_bits
      logic [LEN-1:0] bits;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          bits <= '0;
        end else if (chain.shift[k]) begin
          bits <= {chain.head[k], bits[LEN-1:1]};
        end
      end

      assign chain.tail[k] = bits[0];
      assign chain_state[k*CHAIN_MAX+:CHAIN_MAX] = CHAIN_MAX'(bits);
    end
  end

endmodule
