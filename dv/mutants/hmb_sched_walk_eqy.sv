// =============================================================================
// hmb_sched_walk_eqy.sv : abort walker behind the scheduler's RRF port mux
// =============================================================================

module hmb_sched_walk_eqy
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic [NUM_COLLARS-1:0] visit_mask,
    input  logic [NUM_COLLARS-1:0] drop_mask,
    output logic                   done,
    output logic                   withdraw_valid,
    output logic [   COLLAR_W-1:0] withdraw_mem,

    // preparation side of the port
    input  logic                prep_req,
    input  logic [COLLAR_W-1:0] prep_addr,
    output logic                prep_gnt,
    output logic                prep_rvalid,

    // RRF port
    output logic                rrf_req,
    output logic                rrf_we,
    output logic [COLLAR_W-1:0] rrf_addr,
    output rrf_word_t           rrf_wdata,
    input  logic                rrf_gnt,
    input  logic                rrf_rvalid,
    input  rrf_word_t           rrf_rdata
);

  logic                walking;
  logic                walk_req;
  logic                walk_we;
  logic [COLLAR_W-1:0] walk_addr;

  hmb_sched_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .visit_mask    (visit_mask),
      .drop_mask     (drop_mask),
      .done          (done),
      .port_own      (walking),
      .rrf_req       (walk_req),
      .rrf_we        (walk_we),
      .rrf_addr      (walk_addr),
      .rrf_wdata     (rrf_wdata),
      .rrf_gnt       (rrf_gnt),
      .rrf_rvalid    (rrf_rvalid),
      .rrf_rdata     (rrf_rdata),
      .withdraw_valid(withdraw_valid),
      .withdraw_mem  (withdraw_mem)
  );

  // port mux as in hmb_sched
  assign rrf_req     = walking ? walk_req : prep_req;
  assign rrf_we      = walking && walk_we;
  assign rrf_addr    = walking ? walk_addr : prep_addr;
  assign prep_gnt    = rrf_gnt && !walking;
  assign prep_rvalid = rrf_rvalid && !walking;

endmodule
