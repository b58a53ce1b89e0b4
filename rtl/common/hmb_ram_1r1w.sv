// =============================================================================
// hmb_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module hmb_ram_1r1w #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,

    // write port
    input logic              wen,
    input logic [ADDR_W-1:0] waddr,
    input logic [ WIDTH-1:0] wdata,

    // read port
    input  logic              ren,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  // Users sample rdata only in the cycle after a read, because a macro's read
  // data goes unknown after a cycle without a read.
`ifdef HMB_RAM_MACROS
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif

  // smallest array placed in macros
  localparam int unsigned MACRO_MIN_BITS = 2048;
  localparam bit MACRO = MACRO_BUILD && ((WIDTH * DEPTH) >= MACRO_MIN_BITS);

`ifdef HMB_RAM_MACROS
  // ===========================================================================
  // ASAP7 register file tiles
  // ===========================================================================
  if (MACRO) begin : g_macro
    localparam int unsigned TILE_W = (DEPTH <= 32) ? 46 : 64;
    localparam int unsigned TILE_AW = (DEPTH <= 32) ? 5 : (DEPTH <= 64) ? 6 : 7;
    localparam int unsigned TILES = (WIDTH + TILE_W - 1) / TILE_W;

    logic [TILES*TILE_W-1:0] tile_wdata;
    logic [TILES*TILE_W-1:0] tile_rdata;
    logic [     TILE_AW-1:0] tile_waddr;
    logic [     TILE_AW-1:0] tile_raddr;

    assign tile_wdata = (TILES * TILE_W)'(wdata);
    assign tile_waddr = TILE_AW'(waddr);
    assign tile_raddr = TILE_AW'(raddr);
    assign rdata      = tile_rdata[WIDTH-1:0];

    if (TILES * TILE_W > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^tile_rdata[TILES*TILE_W-1:WIDTH];
    end

    for (genvar t = 0; t < TILES; t++) begin : g_tile
      if (DEPTH <= 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (clk),
            .rclk     (clk),
            .wen_in   (wen),
            .waddr_in (tile_waddr),
            .wdata_in (tile_wdata[t*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}}),
            .ren_in   (ren),
            .raddr_in (tile_raddr),
            .rdata_out(tile_rdata[t*TILE_W+:TILE_W])
        );
      end else if (DEPTH <= 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .rclk     (clk),
            .wen_in   (wen),
            .waddr_in (tile_waddr),
            .wdata_in (tile_wdata[t*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}}),
            .ren_in   (ren),
            .raddr_in (tile_raddr),
            .rdata_out(tile_rdata[t*TILE_W+:TILE_W])
        );
      end else if (DEPTH <= 128) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .rclk     (clk),
            .wen_in   (wen),
            .waddr_in (tile_waddr),
            .wdata_in (tile_wdata[t*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}}),
            .ren_in   (ren),
            .raddr_in (tile_raddr),
            .rdata_out(tile_rdata[t*TILE_W+:TILE_W])
        );
      end else begin : g_unsupported
        $error("hmb_ram_1r1w: no macro for a depth of %0d", DEPTH);
      end
    end
  end
`endif

  // ===========================================================================
  // Behavioural array
  // ===========================================================================
  // A read of the word written on the same edge returns the old content.
  if (!MACRO) begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wen) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ren) begin
        rdata <= mem[raddr];
      end
    end
  end

endmodule
