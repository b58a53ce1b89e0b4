// =============================================================================
// hmb_tap_cdc.sv : TAP register access crossing into clk
// =============================================================================

module hmb_tap_cdc
  import hmb_pkg::*;
  import hmb_tap_pkg::*;
(
    // tck side
    input  logic              tck,
    input  logic              tap_rst_n,
    input  logic              cancel,
    input  logic              start,
    input  logic              start_write,
    input  logic [REG_AW-1:0] start_addr,
    input  logic [WORD_W-1:0] start_wdata,
    output logic              pending,
    output logic [WORD_W-1:0] result_rdata,
    output logic              result_err,

    // clk side
    input logic             clk,
    input logic             rst_n,
          hmb_reg_if.master regs
);

  localparam int unsigned STRB_W = WORD_W / 8;

  typedef enum logic [1:0] {
    XFER_IDLE,
    XFER_BUS,
    XFER_ACK
  } xfer_state_e;

  // ===========================================================================
  // tck side request
  // ===========================================================================
  // The request fields are held from the request rising until the
  // acknowledge is seen, and the next request waits for the acknowledge to
  // fall. A cancel drops the request at once and leaves the answer, if one
  // comes, unread.
  logic              req_tck_q;
  logic              ack_tck;
  logic              write_tck_q;
  logic [REG_AW-1:0] addr_tck_q;
  logic [WORD_W-1:0] wdata_tck_q;
  logic [WORD_W-1:0] answer_rdata_q;
  logic              answer_err_q;
  logic              done_tck;

  assign done_tck = req_tck_q & ack_tck;
  assign pending  = req_tck_q | ack_tck;

  always_ff @(posedge tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      req_tck_q    <= 1'b0;
      result_rdata <= '0;
      result_err   <= 1'b0;
    end else if (cancel) begin
      req_tck_q    <= 1'b0;
      result_rdata <= '0;
      result_err   <= 1'b0;
    end else if (start) begin
      req_tck_q <= 1'b1;
    end else if (done_tck) begin
      req_tck_q    <= 1'b0;
      result_rdata <= answer_rdata_q;
      result_err   <= answer_err_q;
    end
  end

  always_ff @(posedge tck) begin
    if (start) begin
      write_tck_q <= start_write;
      addr_tck_q  <= start_addr;
      wdata_tck_q <= start_wdata;
    end
  end

  // ===========================================================================
  // Synchronizers
  // ===========================================================================
  // Both synchronizer inputs come straight from a flop of the sending
  // domain. A decode of the transfer state could glitch between clk edges
  // and be caught by tck as a false acknowledge.
  logic req_clk;
  logic ack_clk_q;

  hmb_sync u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (req_tck_q),
      .q    (req_clk)
  );

  hmb_sync #(
      .ASYNC_RESET(1'b1)
  ) u_ack_sync (
      .clk  (tck),
      .rst_n(tap_rst_n),
      .d    (ack_clk_q),
      .q    (ack_tck)
  );

  // ===========================================================================
  // clk side transfer
  // ===========================================================================
  // The request synchronizer reads low in reset, so its output counts only
  // from the second cycle after reset, when it shows the real request again.
  // A request that is high then was raised before or during the reset, and its
  // access may already have run. It is refused: acknowledged with an error and
  // no bus access, so the tck side completes it and neither side waits on the
  // other. A request that falls while its access runs was cancelled on the tck
  // side, and its answer is dropped instead of acknowledged.
  localparam int unsigned SYNC_STAGES = 2;

  xfer_state_e                   state_q;
  logic        [SYNC_STAGES-1:0] settle_q;
  logic                          settled;
  logic                          armed_q;
  logic                          dropped_q;
  logic                          accept;
  logic                          refuse;
  logic                          bus_write_q;
  logic        [     REG_AW-1:0] bus_addr_q;
  logic        [     WORD_W-1:0] bus_wdata_q;

  assign settled = settle_q[SYNC_STAGES-1];
  assign accept  = (state_q == XFER_IDLE) & armed_q & req_clk;
  assign refuse  = (state_q == XFER_IDLE) & settled & ~armed_q & req_clk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= XFER_IDLE;
      ack_clk_q <= 1'b0;
      settle_q  <= '0;
      armed_q   <= 1'b0;
      dropped_q <= 1'b0;
    end else begin
      settle_q <= {settle_q[SYNC_STAGES-2:0], 1'b1};
      armed_q  <= armed_q | (settled & ~req_clk);
      case (state_q)
        XFER_IDLE: begin
          dropped_q <= 1'b0;
          if (accept) begin
            state_q <= XFER_BUS;
          end else if (refuse) begin
            state_q   <= XFER_ACK;
            ack_clk_q <= 1'b1;
          end
        end
        XFER_BUS: begin
          dropped_q <= dropped_q | ~req_clk;
          if (regs.ack) begin
            state_q   <= (dropped_q | ~req_clk) ? XFER_IDLE : XFER_ACK;
            ack_clk_q <= ~(dropped_q | ~req_clk);
          end
        end
        XFER_ACK: begin
          if (!req_clk) begin
            state_q   <= XFER_IDLE;
            ack_clk_q <= 1'b0;
          end
        end
        default: begin
          state_q   <= XFER_IDLE;
          ack_clk_q <= 1'b0;
        end
      endcase
    end
  end

  // The tck fields have been stable for at least one clk cycle when the
  // synchronized request is seen, so they are sampled here without a
  // synchronizer.
  always_ff @(posedge clk) begin
    if (accept) begin
      bus_write_q <= write_tck_q;
      bus_addr_q  <= addr_tck_q;
      bus_wdata_q <= wdata_tck_q;
    end
  end

  always_ff @(posedge clk) begin
    if (refuse) begin
      answer_rdata_q <= '0;
      answer_err_q   <= 1'b1;
    end else if (state_q == XFER_BUS && regs.ack) begin
      answer_rdata_q <= bus_write_q ? '0 : regs.rdata;
      answer_err_q   <= regs.err;
    end
  end

  assign regs.req   = state_q == XFER_BUS;
  assign regs.write = bus_write_q;
  assign regs.addr  = bus_addr_q;
  assign regs.wdata = bus_wdata_q;
  assign regs.wstrb = bus_write_q ? {STRB_W{1'b1}} : '0;

endmodule
