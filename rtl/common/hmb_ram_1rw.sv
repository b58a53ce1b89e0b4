// =============================================================================
// hmb_ram_1rw.sv : single-port RAM wrapper
// =============================================================================

module hmb_ram_1rw #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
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
  // ASAP7 macro tiles
  // ===========================================================================
  // Up to 128 words, a register file tile is used with one address on both
  // ports, because it is smaller than the single-port RAM of the same depth.
  // Its read data goes unknown on a write, as the wrapper allows.
  if (MACRO) begin : g_macro
    localparam int unsigned TILE_W = (DEPTH <= 32) ? 46 : (DEPTH <= 128) ? 64 : 34;
    localparam int unsigned TILE_AW = (DEPTH <= 32) ? 5 : (DEPTH <= 64) ? 6 : (DEPTH <= 128) ? 7 : 8;
    localparam int unsigned TILES = (WIDTH + TILE_W - 1) / TILE_W;

    logic [TILES*TILE_W-1:0] tile_wdata;
    logic [TILES*TILE_W-1:0] tile_rdata;
    logic [     TILE_AW-1:0] tile_addr;

    assign tile_wdata = (TILES * TILE_W)'(wdata);
    assign tile_addr  = TILE_AW'(addr);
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
            .wen_in   (en && we),
            .waddr_in (tile_addr),
            .wdata_in (tile_wdata[t*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}}),
            .ren_in   (en && !we),
            .raddr_in (tile_addr),
            .rdata_out(tile_rdata[t*TILE_W+:TILE_W])
        );
      end else if (DEPTH <= 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .rclk     (clk),
            .wen_in   (en && we),
            .waddr_in (tile_addr),
            .wdata_in (tile_wdata[t*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}}),
            .ren_in   (en && !we),
            .raddr_in (tile_addr),
            .rdata_out(tile_rdata[t*TILE_W+:TILE_W])
        );
      end else if (DEPTH <= 128) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .rclk     (clk),
            .wen_in   (en && we),
            .waddr_in (tile_addr),
            .wdata_in (tile_wdata[t*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}}),
            .ren_in   (en && !we),
            .raddr_in (tile_addr),
            .rdata_out(tile_rdata[t*TILE_W+:TILE_W])
        );
      end else if (DEPTH <= 256) begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata[t*TILE_W+:TILE_W]),
            .rd_out (tile_rdata[t*TILE_W+:TILE_W])
        );
      end else begin : g_unsupported
        $error("hmb_ram_1rw: no macro for a depth of %0d", DEPTH);
      end
    end
  end
`endif

  // ===========================================================================
  // Behavioural array
  // ===========================================================================
  // No reset: the content and the read register start unknown, as in the macro.
  if (!MACRO) begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

endmodule
