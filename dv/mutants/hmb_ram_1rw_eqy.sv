// =============================================================================
// hmb_ram_1rw_eqy.sv : single-port RAM wrapper set for eqy proofs
// =============================================================================

module hmb_ram_1rw_eqy #(
    parameter int          NUM          = 4,
    parameter int unsigned DEPTH  [NUM] = '{32, 48, 100, 200},
    parameter int unsigned WIDTH  [NUM] = '{64, 44, 30, 20},
    parameter int          ADDR_W       = 8,
    parameter int          WIDTH_W      = 64
) (
    input  logic                        clk,
    input  logic [NUM-1:0]              en,
    input  logic [NUM-1:0]              we,
    input  logic [NUM-1:0][ ADDR_W-1:0] addr,
    input  logic [NUM-1:0][WIDTH_W-1:0] wdata,
    output logic [NUM-1:0][WIDTH_W-1:0] rdata
);

  // Every tile class is taken with pad bits. A geometry that fills its tiles
  // exactly is left out, because the mutated pad select is reversed there and
  // the frontend rejects it.
  for (genvar i = 0; i < NUM; i++) begin : g_ram
    localparam int unsigned AW = $clog2(DEPTH[i]);

    logic [WIDTH[i]-1:0] word;

    hmb_ram_1rw #(
        .WIDTH(WIDTH[i]),
        .DEPTH(DEPTH[i])
    ) u_ram (
        .clk  (clk),
        .en   (en[i]),
        .we   (we[i]),
        .addr (addr[i][AW-1:0]),
        .wdata(wdata[i][WIDTH[i]-1:0]),
        .rdata(word)
    );

    assign rdata[i] = WIDTH_W'(word);
  end

endmodule
