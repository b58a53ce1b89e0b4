// =============================================================================
// hmb_ram_tb.sv : RAM wrapper unit testbench harness
// =============================================================================

module hmb_ram_tb #(
    // Each tile class is taken at and above its tile width, and below it
    // where the array still reaches the macro threshold of 2,048 bits. The
    // first geometry of each list stays under the threshold, so it keeps the
    // behavioural array.
    parameter int          NUM_1RW              = 13,
    parameter int unsigned DEPTH_1RW[NUM_1RW]   = '{16, 16, 32, 32, 48, 64, 64, 100, 128, 128, 200, 256, 256},
    parameter int unsigned WIDTH_1RW[NUM_1RW]   = '{32, 136, 64, 92, 44, 64, 100, 30, 64, 72, 20, 34, 40},
    parameter int          NUM_1R1W             = 7,
    parameter int unsigned DEPTH_1R1W[NUM_1R1W] = '{16, 16, 32, 48, 64, 100, 128},
    parameter int unsigned WIDTH_1R1W[NUM_1R1W] = '{32, 136, 92, 44, 100, 30, 64},
    parameter int          ADDR_W               = 8,
    parameter int          WIDTH_W              = 136
) (
    input logic clk,

    // single-port wrappers
    input  logic [NUM_1RW-1:0]              rw_en,
    input  logic [NUM_1RW-1:0]              rw_we,
    input  logic [NUM_1RW-1:0][ ADDR_W-1:0] rw_addr,
    input  logic [NUM_1RW-1:0][WIDTH_W-1:0] rw_wdata,
    output logic [NUM_1RW-1:0][WIDTH_W-1:0] rw_rdata,

    // one-read one-write wrappers
    input  logic [NUM_1R1W-1:0]              rd_wen,
    input  logic [NUM_1R1W-1:0][ ADDR_W-1:0] rd_waddr,
    input  logic [NUM_1R1W-1:0][WIDTH_W-1:0] rd_wdata,
    input  logic [NUM_1R1W-1:0]              rd_ren,
    input  logic [NUM_1R1W-1:0][ ADDR_W-1:0] rd_raddr,
    output logic [NUM_1R1W-1:0][WIDTH_W-1:0] rd_rdata
);

  // ===========================================================================
  // Single-port wrappers
  // ===========================================================================
  for (genvar i = 0; i < NUM_1RW; i++) begin : g_1rw
    localparam int unsigned DEPTH = DEPTH_1RW[i];
    localparam int unsigned WIDTH = WIDTH_1RW[i];
    localparam int unsigned AW = $clog2(DEPTH);

    logic [WIDTH-1:0] rdata;

    hmb_ram_1rw #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (rw_en[i]),
        .we   (rw_we[i]),
        .addr (rw_addr[i][AW-1:0]),
        .wdata(rw_wdata[i][WIDTH-1:0]),
        .rdata(rdata)
    );

    assign rw_rdata[i] = WIDTH_W'(rdata);
  end

  // ===========================================================================
  // One-read one-write wrappers
  // ===========================================================================
  for (genvar i = 0; i < NUM_1R1W; i++) begin : g_1r1w
    localparam int unsigned DEPTH = DEPTH_1R1W[i];
    localparam int unsigned WIDTH = WIDTH_1R1W[i];
    localparam int unsigned AW = $clog2(DEPTH);

    logic [WIDTH-1:0] rdata;

    hmb_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .wen  (rd_wen[i]),
        .waddr(rd_waddr[i][AW-1:0]),
        .wdata(rd_wdata[i][WIDTH-1:0]),
        .ren  (rd_ren[i]),
        .raddr(rd_raddr[i][AW-1:0]),
        .rdata(rdata)
    );

    assign rd_rdata[i] = WIDTH_W'(rdata);
  end

endmodule
