// =============================================================================
// hmb_rrf_sva.sv : repair register file port checks
// =============================================================================

module hmb_rrf_sva
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter int unsigned NUM_PORTS    = 5,
    parameter int unsigned NUM_WORDS    = 16,
    parameter int unsigned WORD_AW      = 4,
    parameter int unsigned PORT_FUSE    = 0,
    parameter int unsigned PORT_CSR     = 4,
    parameter int unsigned CSR_WAIT_MAX = 4
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     clear_active,
    input logic                                     clear_step,
    input logic       [  WORD_AW-1:0]               clear_addr,
    input logic                                     rrf_ready,
    input logic       [NUM_PORTS-1:0]               req_vec,
    input logic       [NUM_PORTS-1:0]               we_vec,
    input logic       [NUM_PORTS-1:0][COLLAR_W-1:0] addr_vec,
    input logic       [NUM_PORTS-1:0]               gnt_vec,
    input logic       [NUM_PORTS-1:0]               rvalid_vec,
    input logic                                     access_en,
    input logic                                     access_we,
    input logic       [  WORD_AW-1:0]               access_addr,
    input rrf_word_t                                ram_rdata,
    input spare_use_t [NUM_WORDS-1:0]               spare_use
);

  default clocking cb @(posedge clk);
  endclocking

  // The checks wait for the first reset. An initial block gives the flag its
  // start value, because a random power-up 1 would enable them before it.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= reset_seen | ~rst_n;

  default disable iff (!rst_n || !reset_seen);

  // ===========================================================================
  // Arbiter
  // ===========================================================================
  a_grant_onehot :
  assert property ($onehot0(gnt_vec));

  a_grant_has_request :
  assert property ((gnt_vec & ~req_vec) == '0);

  // only the fuse merge, and only on a word already cleared
  a_clear_grant_fuse_only :
  assert property (clear_active |-> (gnt_vec & ~(NUM_PORTS'(1) << PORT_FUSE)) == '0);

  logic [NUM_WORDS-1:0] cleared;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleared <= '0;
    end else if (clear_step) begin
      cleared[clear_addr] <= 1'b1;
    end
  end

  a_clear_fuse_behind_pass :
  assert property (clear_active && gnt_vec[PORT_FUSE] |-> cleared[addr_vec[PORT_FUSE][WORD_AW-1:0]]);

  a_csr_wait_bound :
  assert property (req_vec[PORT_CSR] && !clear_active |-> ##[0:CSR_WAIT_MAX] gnt_vec[PORT_CSR]);

  a_ready_after_clear :
  assert property (rrf_ready == !clear_active);

  // ===========================================================================
  // Spare use table
  // ===========================================================================
  // The RAM has no reset, so a word is compared only once the clear pass has
  // written it.
  a_use_matches_word :
  assert property (rrf_ready && $past(
      access_en && !access_we
  ) |-> spare_use_of(
      ram_rdata,
      desc_of(
          COLLAR_W'($past(access_addr))
      ).spare_rows,
      desc_of(
          COLLAR_W'($past(access_addr))).spare_cols
  ) == spare_use[$past(
      access_addr
  )]);

  // ===========================================================================
  // Requester protocol
  // ===========================================================================
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_hold_request :
    assert property (req_vec[p] && !gnt_vec[p] |=> req_vec[p]);

    a_hold_command :
    assert property (req_vec[p] && !gnt_vec[p] |=> $stable(we_vec[p]) && $stable(addr_vec[p]));

    a_read_return :
    assert property (gnt_vec[p] && !we_vec[p] |-> ##2 rvalid_vec[p]);

    a_return_has_read :
    assert property (rvalid_vec[p] |-> $past(gnt_vec[p] && !we_vec[p], 2));
  end

endmodule

bind hmb_rrf hmb_rrf_sva #(
    .NUM_PORTS   (NUM_PORTS),
    .NUM_WORDS   (hmb_build_pkg::NUM_COLLARS),
    .WORD_AW     (WORD_AW),
    .PORT_FUSE   (PORT_FUSE),
    .PORT_CSR    (PORT_CSR),
    .CSR_WAIT_MAX(CSR_WAIT_MAX)
) u_rrf_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear_active(clear_active),
    .clear_step  (clear_step),
    .clear_addr  (clear_addr),
    .rrf_ready   (rrf_ready),
    .req_vec     (req_vec),
    .we_vec      (we_vec),
    .addr_vec    (addr_vec),
    .gnt_vec     (gnt_vec),
    .rvalid_vec  (rvalid_vec),
    .access_en   (access_en),
    .access_we   (access_we),
    .access_addr (access_addr),
    .ram_rdata   (ram_rdata),
    .spare_use   (spare_use)
);
