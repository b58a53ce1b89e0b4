// =============================================================================
// hmb_apb.sv : APB4 slave onto the register bus
// =============================================================================

module hmb_apb
  import hmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    input  logic [REG_AW-1:0] paddr,
    input  logic [      31:0] pwdata,
    input  logic [       3:0] pstrb,
    input  logic [       2:0] pprot,
    output logic [      31:0] prdata,
    output logic              pready,
    output logic              pslverr,

    // register bus
    hmb_reg_if.master regs
);

  localparam int unsigned STRB_W = 4;

  logic              req_q;
  logic              write_q;
  logic [REG_AW-1:0] addr_q;
  logic [      31:0] wdata_q;
  logic [STRB_W-1:0] wstrb_q;
  logic              launch;

  // ===========================================================================
  // Request launch
  // ===========================================================================
  // A transfer is launched in its setup cycle and the register file answers
  // one cycle after it takes the request, so pready rises in the second
  // access cycle at the earliest. Launching on psel alone also picks up a
  // transfer that was already in its access phase when rst_n rose.
  assign launch = psel & ~req_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q   <= 1'b0;
      write_q <= 1'b0;
      addr_q  <= '0;
      wdata_q <= '0;
      wstrb_q <= '0;
    end else if (launch) begin
      req_q   <= 1'b1;
      write_q <= pwrite;
      addr_q  <= paddr;
      wdata_q <= pwdata;
      wstrb_q <= pwrite ? pstrb : '0;
    end else if (regs.ack) begin
      req_q <= 1'b0;
    end
  end

  assign regs.req = req_q;
  assign regs.write = write_q;
  assign regs.addr = addr_q;
  assign regs.wdata = wdata_q;
  assign regs.wstrb = wstrb_q;

  // ===========================================================================
  // Completion
  // ===========================================================================
  // The answer flops sit in the register file. rst_n gates pready directly
  // because a synchronous reset alone would leave a stale ack visible for the
  // first reset cycle.
  assign pready = regs.ack & rst_n;
  assign prdata = regs.ack ? regs.rdata : '0;
  assign pslverr = regs.ack & regs.err;

  // protection is accepted and ignored, penable is implied by the launch
  logic unused_inputs;
  assign unused_inputs = ^{penable, pprot};

endmodule
