// =============================================================================
// hmb_rdist.sv : repair chain load and check
// =============================================================================

module hmb_rdist
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hmb_load_if.rdist   load,
    hmb_fuse_if.rdist   fuse,
    hmb_rrf_if.req_port rrf,
    hmb_chain_if.rdist  chain
);

  // ===========================================================================
  // Load control
  // ===========================================================================
  logic                  power_on;
  logic                  loading;
  logic                  start;
  logic                  load_end;
  logic [NUM_CHAINS-1:0] chain_finished;
  logic [NUM_CHAINS-1:0] chain_mismatch;
  logic [NUM_CHAINS-1:0] chain_done;
  logic [NUM_CHAINS-1:0] chain_bad;
  logic                  load_done;
  logic                  load_error;
  logic                  repair_done;

  // A request before the power-on load would ship images that the fuse merge
  // has not finished, so it is ignored until that load has started.
  assign start    = !loading && (power_on ? (load.rrf_ready && fuse.sensed) : load.req);
  assign load_end = loading && (&chain_done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_on    <= 1'b1;
      loading     <= 1'b0;
      chain_done  <= '0;
      chain_bad   <= '0;
      load_done   <= 1'b0;
      load_error  <= 1'b0;
      repair_done <= 1'b0;
    end else begin
      load_done <= load_end;
      if (start) begin
        power_on    <= 1'b0;
        loading     <= 1'b1;
        chain_done  <= '0;
        chain_bad   <= '0;
        load_error  <= 1'b0;
        repair_done <= 1'b0;
      end else if (load_end) begin
        loading     <= 1'b0;
        load_error  <= |chain_bad;
        repair_done <= ~|chain_bad;
      end else begin
        chain_done <= chain_done | chain_finished;
        chain_bad  <= chain_bad | chain_mismatch;
      end
    end
  end

  assign load.busy         = loading || power_on;
  assign load.done         = load_done;
  assign load.error        = load_error;
  assign load.repair_done  = repair_done;
  assign chain.repair_done = repair_done;

  // ===========================================================================
  // Word fetch
  // ===========================================================================
  localparam int unsigned TAG_DEPTH = 2;

  logic [NUM_CHAINS-1:0]               fetch_req;
  logic [NUM_CHAINS-1:0][COLLAR_W-1:0] fetch_addr;
  logic [NUM_CHAINS-1:0]               fetch_take;
  logic [NUM_CHAINS-1:0]               word_valid;
  logic [   CHAIN_W-1:0]               rotate;
  logic                                port_free;
  logic                                pick_valid;
  logic [   CHAIN_W-1:0]               pick;
  logic                                port_req;
  logic [  COLLAR_W-1:0]               port_addr;
  logic [   CHAIN_W-1:0]               port_chain;
  logic [ TAG_DEPTH-1:0][ CHAIN_W-1:0] tag_pipe;

  // Round robin, starting after the last chain served. The chain index wraps
  // in CHAIN_W bits and is kept unsigned, because a signed index above one
  // reads as negative, past the array, and elaborates to x.
  always_comb begin
    pick_valid = 1'b0;
    pick       = '0;
    for (int offset = NUM_CHAINS; offset >= 1; offset--) begin
      if (fetch_req[rotate+CHAIN_W'(offset)]) begin
        pick_valid = 1'b1;
        pick       = rotate + CHAIN_W'(offset);
      end
    end
  end

  assign port_free  = !port_req || rrf.gnt;
  assign fetch_take = (port_free && pick_valid) ? (NUM_CHAINS'(1) << pick) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotate     <= '0;
      port_req   <= 1'b0;
      port_addr  <= '0;
      port_chain <= '0;
      tag_pipe   <= '0;
    end else begin
      if (port_free) begin
        port_req <= pick_valid;
        if (pick_valid) begin
          rotate     <= pick;
          port_addr  <= fetch_addr[pick];
          port_chain <= pick;
        end
      end
      tag_pipe <= {tag_pipe[TAG_DEPTH-2:0], port_chain};
    end
  end

  assign rrf.req   = port_req;
  assign rrf.we    = 1'b0;
  assign rrf.addr  = port_addr;
  assign rrf.wdata = '0;

  always_comb begin
    word_valid = '0;
    if (rrf.rvalid) begin
      word_valid[tag_pipe[TAG_DEPTH-1]] = 1'b1;
    end
  end

  // ===========================================================================
  // Chain streamers
  // ===========================================================================
  for (genvar k = 0; k < NUM_CHAINS; k++) begin : g_chain
    hmb_rdist_chain #(
        .CHAIN(k)
    ) u_chain (
        .clk       (clk),
        .rst_n     (rst_n),
        .start     (start),
        .finished  (chain_finished[k]),
        .mismatch  (chain_mismatch[k]),
        .fetch_req (fetch_req[k]),
        .fetch_addr(fetch_addr[k]),
        .fetch_take(fetch_take[k]),
        .word_valid(word_valid[k]),
        .word      (rrf.rdata),
        .shift     (chain.shift[k]),
        .head      (chain.head[k]),
        .tail      (chain.tail[k])
    );
  end

endmodule
