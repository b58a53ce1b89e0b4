// =============================================================================
// hmb_rrf_formal.sv : repair register file arbiter proof harness
// =============================================================================

module hmb_rrf_formal
  import hmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // requests
    input logic      [4:0]               req,
    input logic      [4:0]               we,
    input logic      [4:0][COLLAR_W-1:0] addr,
    input rrf_word_t [4:0]               wdata
);

  localparam int unsigned NUM_PORTS = 5;
  localparam int unsigned PORT_CSR = 4;
  localparam int unsigned CSR_WAIT_MAX = 4;

  // ===========================================================================
  // Design
  // ===========================================================================
  hmb_rrf_if port[NUM_PORTS] ();
  hmb_load_if status ();

  logic [NUM_PORTS-1:0] gnt;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port[p].req   = req[p];
    assign port[p].we    = we[p];
    assign port[p].addr  = addr[p];
    assign port[p].wdata = wdata[p];
    assign gnt[p]        = port[p].gnt;
  end

  hmb_rrf u_rrf (
      .clk   (clk),
      .rst_n (rst_n),
      .fuse  (port[0]),
      .ra2   (port[1]),
      .rdist (port[2]),
      .sched (port[3]),
      .csr   (port[4]),
      .status(status)
  );

  // ===========================================================================
  // Reset and requester protocol
  // ===========================================================================
  // The only initialized flop: it holds the proof's first step in reset.
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  logic [NUM_PORTS-1:0] req_q;
  logic [NUM_PORTS-1:0] gnt_q;
  logic [NUM_PORTS-1:0] we_q;
  logic [NUM_PORTS-1:0][COLLAR_W-1:0] addr_q;
  logic rst_n_q;

  always_ff @(posedge clk) begin
    req_q   <= req;
    gnt_q   <= gnt;
    we_q    <= we;
    addr_q  <= addr;
    rst_n_q <= rst_n;
  end

  // a request and its command are held until granted
  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!init_q && rst_n && rst_n_q && req_q[p] && !gnt_q[p]) begin
        assume (req[p] && we[p] == we_q[p] && addr[p] == addr_q[p]);
      end
    end
  end

  // ===========================================================================
  // Register access wait
  // ===========================================================================
  logic [2:0] csr_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr_wait_q <= '0;
    end else if (req[PORT_CSR] && !gnt[PORT_CSR] && status.rrf_ready) begin
      csr_wait_q <= csr_wait_q + 1'b1;
    end else begin
      csr_wait_q <= '0;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (rst_n) begin
      p_grant_onehot : assert ((gnt & (gnt - 1'b1)) == '0);
      p_grant_has_request : assert ((gnt & ~req) == '0);
      p_csr_wait_bound :
      assert (!(req[PORT_CSR] && status.rrf_ready && csr_wait_q == 3'(CSR_WAIT_MAX)
                && !gnt[PORT_CSR]));
      p_clear_fuse_only : assert (status.rrf_ready || (gnt & ~NUM_PORTS'(1)) == '0);

      // induction strengthening
      p_wait_below_design : assert (csr_wait_q <= 3'(u_rrf.csr_wait));
      p_design_wait_max : assert (u_rrf.csr_wait <= 3'(CSR_WAIT_MAX));
      p_ready_after_clear : assert (status.rrf_ready == !u_rrf.clear_active);
    end
  end

endmodule
