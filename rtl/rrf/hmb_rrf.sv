// =============================================================================
// hmb_rrf.sv : repair register file and its arbiter
// =============================================================================

module hmb_rrf
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // requester ports, highest priority first
    hmb_rrf_if.rrf fuse,
    hmb_rrf_if.rrf ra2,
    hmb_rrf_if.rrf rdist,
    hmb_rrf_if.rrf sched,
    hmb_rrf_if.rrf csr,

    // clear pass status
    hmb_load_if.rrf status,

    // spares used by every word
    output spare_use_t [NUM_COLLARS-1:0] spare_use
);

  // ===========================================================================
  // Parameters
  // ===========================================================================
  localparam int unsigned NUM_PORTS = 5;
  localparam int unsigned WORD_AW = (NUM_COLLARS > 1) ? $clog2(NUM_COLLARS) : 1;

  localparam int unsigned PORT_FUSE = 0;
  localparam int unsigned PORT_RA2 = 1;
  localparam int unsigned PORT_DIST = 2;
  localparam int unsigned PORT_SCHED = 3;
  localparam int unsigned PORT_CSR = 4;

  // ===========================================================================
  // Port gather
  // ===========================================================================
  logic      [NUM_PORTS-1:0]               req_vec;
  logic      [NUM_PORTS-1:0]               we_vec;
  logic      [NUM_PORTS-1:0][COLLAR_W-1:0] addr_vec;
  rrf_word_t [NUM_PORTS-1:0]               wdata_vec;
  logic      [NUM_PORTS-1:0]               gnt_vec;
  logic      [NUM_PORTS-1:0]               rvalid_vec;
  rrf_word_t                               ram_rdata;

  assign req_vec[PORT_FUSE]    = fuse.req;
  assign req_vec[PORT_RA2]     = ra2.req;
  assign req_vec[PORT_DIST]    = rdist.req;
  assign req_vec[PORT_SCHED]   = sched.req;
  assign req_vec[PORT_CSR]     = csr.req;

  assign we_vec[PORT_FUSE]     = fuse.we;
  assign we_vec[PORT_RA2]      = ra2.we;
  assign we_vec[PORT_DIST]     = rdist.we;
  assign we_vec[PORT_SCHED]    = sched.we;
  assign we_vec[PORT_CSR]      = csr.we;

  assign addr_vec[PORT_FUSE]   = fuse.addr;
  assign addr_vec[PORT_RA2]    = ra2.addr;
  assign addr_vec[PORT_DIST]   = rdist.addr;
  assign addr_vec[PORT_SCHED]  = sched.addr;
  assign addr_vec[PORT_CSR]    = csr.addr;

  assign wdata_vec[PORT_FUSE]  = fuse.wdata;
  assign wdata_vec[PORT_RA2]   = ra2.wdata;
  assign wdata_vec[PORT_DIST]  = rdist.wdata;
  assign wdata_vec[PORT_SCHED] = sched.wdata;
  assign wdata_vec[PORT_CSR]   = csr.wdata;

  assign fuse.gnt              = gnt_vec[PORT_FUSE];
  assign ra2.gnt               = gnt_vec[PORT_RA2];
  assign rdist.gnt             = gnt_vec[PORT_DIST];
  assign sched.gnt             = gnt_vec[PORT_SCHED];
  assign csr.gnt               = gnt_vec[PORT_CSR];

  assign fuse.rvalid           = rvalid_vec[PORT_FUSE];
  assign ra2.rvalid            = rvalid_vec[PORT_RA2];
  assign rdist.rvalid          = rvalid_vec[PORT_DIST];
  assign sched.rvalid          = rvalid_vec[PORT_SCHED];
  assign csr.rvalid            = rvalid_vec[PORT_CSR];

  assign fuse.rdata            = ram_rdata;
  assign ra2.rdata             = ram_rdata;
  assign rdist.rdata           = ram_rdata;
  assign sched.rdata           = ram_rdata;
  assign csr.rdata             = ram_rdata;

  // ===========================================================================
  // Clear pass
  // ===========================================================================
  logic               clear_active;
  logic [WORD_AW-1:0] clear_addr;
  logic               clear_last;
  logic               clear_step;
  logic               fuse_early;
  logic               rrf_ready;

  // The fuse merge may use a word the pass has already cleared, and the pass
  // waits for that cycle, so the power-on sense runs beside the pass.
  assign fuse_early = clear_active && req_vec[PORT_FUSE]
      && (addr_vec[PORT_FUSE] < COLLAR_W'(clear_addr));
  assign clear_step = clear_active && !fuse_early;
  assign clear_last = (clear_addr == WORD_AW'(NUM_COLLARS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_active <= 1'b1;
      clear_addr   <= '0;
      rrf_ready    <= 1'b0;
    end else if (clear_step) begin
      clear_addr <= clear_addr + WORD_AW'(1);
      if (clear_last) begin
        clear_active <= 1'b0;
        rrf_ready    <= 1'b1;
      end
    end
  end

  assign status.rrf_ready = rrf_ready;

  // ===========================================================================
  // Register access wait bound
  // ===========================================================================
  // A register request that has waited CSR_WAIT_MAX cycles goes ahead of the
  // fixed priority, which bounds its wait outside the clear pass.
  localparam int unsigned CSR_WAIT_MAX = 4;
  localparam int unsigned CSR_WAIT_W = $clog2(CSR_WAIT_MAX + 1);

  logic [CSR_WAIT_W-1:0] csr_wait;
  logic                  csr_urgent;

  assign csr_urgent = req_vec[PORT_CSR] && (csr_wait == CSR_WAIT_W'(CSR_WAIT_MAX));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr_wait <= '0;
    end else if (!req_vec[PORT_CSR] || gnt_vec[PORT_CSR]) begin
      csr_wait <= '0;
    end else if (!csr_urgent) begin
      csr_wait <= csr_wait + 1'b1;
    end
  end

  // ===========================================================================
  // Arbiter
  // ===========================================================================
  logic      [WORD_AW-1:0] grant_addr;
  logic                    grant_we;
  rrf_word_t               grant_wdata;

  always_comb begin
    gnt_vec = '0;
    if (fuse_early) begin
      gnt_vec[PORT_FUSE] = 1'b1;
    end else if (csr_urgent && !clear_active) begin
      gnt_vec[PORT_CSR] = 1'b1;
    end else if (!clear_active) begin
      for (int p = NUM_PORTS - 1; p >= 0; p--) begin
        if (req_vec[p]) begin
          gnt_vec = NUM_PORTS'(1) << p;
        end
      end
    end
  end

  always_comb begin
    grant_addr  = '0;
    grant_we    = 1'b0;
    grant_wdata = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (gnt_vec[p]) begin
        grant_addr  = addr_vec[p][WORD_AW-1:0];
        grant_we    = we_vec[p];
        grant_wdata = wdata_vec[p];
      end
    end
  end

  // ===========================================================================
  // Access stage
  // ===========================================================================
  // The RAM inputs are registered, so the macro sees only flop outputs and the
  // arbiter gets a whole cycle.
  logic                      access_en;
  logic                      access_we;
  logic      [  WORD_AW-1:0] access_addr;
  rrf_word_t                 access_wdata;
  logic      [NUM_PORTS-1:0] access_read;
  logic      [NUM_PORTS-1:0] return_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_en   <= 1'b0;
      access_we   <= 1'b0;
      access_addr <= '0;
      access_read <= '0;
      return_read <= '0;
    end else begin
      access_en   <= clear_step | (|gnt_vec);
      access_we   <= clear_step | grant_we;
      access_addr <= clear_step ? clear_addr : grant_addr;
      access_read <= grant_we ? '0 : gnt_vec;
      return_read <= access_read;
    end
  end

  always_ff @(posedge clk) begin
    access_wdata <= clear_step ? '0 : grant_wdata;
  end

  assign rvalid_vec = return_read;

  // ===========================================================================
  // Spare use table
  // ===========================================================================
  // Every write to the RAM passes the access stage, so the table follows the
  // words with no read and the scheduler gets its counts from flops. Each
  // entry counts only the spares of its own descriptor, because a word may
  // hold valid fields beyond them that no image or record carries.
  for (genvar c = 0; c < NUM_COLLARS; c++) begin : g_use
    localparam desc_t DESC = desc_of(COLLAR_W'(c));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        spare_use[c] <= '0;
      end else if (access_en && access_we && access_addr == WORD_AW'(c)) begin
        spare_use[c] <= spare_use_of(access_wdata, DESC.spare_rows, DESC.spare_cols);
      end
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================
  hmb_ram_1rw #(
      .WIDTH(RRF_W),
      .DEPTH(NUM_COLLARS)
  ) u_ram (
      .clk  (clk),
      .en   (access_en),
      .we   (access_we),
      .addr (access_addr),
      .wdata(access_wdata),
      .rdata(ram_rdata)
  );

endmodule
