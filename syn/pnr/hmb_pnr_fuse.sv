// =============================================================================
// hmb_pnr_fuse.sv : plain-port layout wrapper of the fuse controller
// =============================================================================

module hmb_pnr_fuse
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // commands and status
    input  logic                  fuse_sense_start,
    input  logic                  fuse_prog_start,
    input  logic                  fuse_abort,
    output logic                  fuse_busy,
    output logic                  fuse_done,
    output logic                  fuse_sensed,
    output logic                  fuse_err,
    output logic [FUSE_CNT_W-1:0] fuse_next_rec,
    output logic [FUSE_CNT_W-1:0] fuse_bad_recs,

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

    // eFuse macro
    output logic [FUSE_AW-1:0] efuse_addr,
    output logic               efuse_sense,
    input  logic               efuse_rvalid,
    input  logic [       31:0] efuse_rdata,
    output logic               efuse_prog,
    output logic [        4:0] efuse_bit
);

  hmb_fuse_if fuse ();
  hmb_rrf_if rrf ();
  hmb_load_if load ();

  // commands and status
  assign fuse.sense_start = fuse_sense_start;
  assign fuse.prog_start  = fuse_prog_start;
  assign fuse.abort       = fuse_abort;
  assign fuse_busy        = fuse.busy;
  assign fuse_done        = fuse.done;
  assign fuse_sensed      = fuse.sensed;
  assign fuse_err         = fuse.err;
  assign fuse_next_rec    = fuse.next_rec;
  assign fuse_bad_recs    = fuse.bad_recs;

  // repair register file
  assign rrf_req          = rrf.req;
  assign rrf_we           = rrf.we;
  assign rrf_addr         = rrf.addr;
  assign rrf_wdata        = rrf.wdata;
  assign rrf.gnt          = rrf_gnt;
  assign rrf.rvalid       = rrf_rvalid;
  assign rrf.rdata        = rrf_rdata;

  // chain load status
  assign load.busy        = load_busy;
  assign load.error       = load_error;
  assign load.repair_done = load_repair_done;
  assign load.rrf_ready   = load_rrf_ready;

  hmb_fuse u_fuse (
      .clk         (clk),
      .rst_n       (rst_n),
      .fuse        (fuse.fuse),
      .rrf         (rrf.req_port),
      .load        (load.mon),
      .efuse_addr  (efuse_addr),
      .efuse_sense (efuse_sense),
      .efuse_rvalid(efuse_rvalid),
      .efuse_rdata (efuse_rdata),
      .efuse_prog  (efuse_prog),
      .efuse_bit   (efuse_bit)
  );

endmodule
