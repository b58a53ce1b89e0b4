// =============================================================================
// hmb_ram_sva.sv : RAM wrapper address checks
// =============================================================================

module hmb_ram_sva #(
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned ADDR_W = 4
) (
    input logic              clk,
    input logic              en,
    input logic [ADDR_W-1:0] addr
);

  default clocking cb @(posedge clk);
  endclocking

  // ===========================================================================
  // Access
  // ===========================================================================
  a_addr_in_range :
  assert property (en |-> 32'(addr) < DEPTH);

  a_addr_known :
  assert property (en |-> !$isunknown(addr));

endmodule

bind hmb_ram_1rw hmb_ram_sva #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_sva (
    .clk (clk),
    .en  (en),
    .addr(addr)
);

bind hmb_ram_1r1w hmb_ram_sva #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_write_sva (
    .clk (clk),
    .en  (wen),
    .addr(waddr)
);

bind hmb_ram_1r1w hmb_ram_sva #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_read_sva (
    .clk (clk),
    .en  (ren),
    .addr(raddr)
);
