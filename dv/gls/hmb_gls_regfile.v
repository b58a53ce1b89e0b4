// =============================================================================
// hmb_gls_regfile.v : ASAP7 fakeregfile macro models for Icarus
// =============================================================================

// Pins follow the platform's liberty files: a registered read on rclk with
// ren_in, a write on wclk with wen_in and a bit mask (1 writes the bit). The
// read data holds while ren_in is low, and a read of the word being written
// returns the old data. The array starts unknown, as the macro's content is
// undefined at power-up, and an unknown enable or address corrupts it.
module hmb_gls_regfile #(
  parameter BITS       = 64,
  parameter WORD_DEPTH = 128,
  parameter ADDR_WIDTH = 7
) (
  output reg  [BITS-1:0]       rdata_out,
  input  wire [ADDR_WIDTH-1:0] raddr_in,
  input  wire                  ren_in,
  input  wire [BITS-1:0]       wdata_in,
  input  wire [ADDR_WIDTH-1:0] waddr_in,
  input  wire                  wen_in,
  input  wire [BITS-1:0]       wmask_in,
  input  wire                  rclk,
  input  wire                  wclk
);

  reg [BITS-1:0] mem [0:WORD_DEPTH-1];

  integer word;

  // ===========================================================================
  // Write
  // ===========================================================================
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && (^waddr_in) !== 1'bx) begin
      if (waddr_in < WORD_DEPTH) begin
        mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < WORD_DEPTH; word = word + 1) begin
        mem[word] <= {BITS{1'bx}};
      end
    end
  end

  // ===========================================================================
  // Read
  // ===========================================================================
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && (^raddr_in) !== 1'bx) begin
      rdata_out <= (raddr_in < WORD_DEPTH) ? mem[raddr_in] : {BITS{1'bx}};
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {BITS{1'bx}};
    end
  end

endmodule

// =============================================================================
// Platform macro names
// =============================================================================
module fakeregfile_32x46 (
  output wire [45:0] rdata_out,
  input  wire [4:0]  raddr_in,
  input  wire        ren_in,
  input  wire [45:0] wdata_in,
  input  wire [4:0]  waddr_in,
  input  wire        wen_in,
  input  wire [45:0] wmask_in,
  input  wire        rclk,
  input  wire        wclk
);
  hmb_gls_regfile #(
    .BITS       (46),
    .WORD_DEPTH (32),
    .ADDR_WIDTH (5)
  ) u_array (
    .rdata_out (rdata_out),
    .raddr_in  (raddr_in),
    .ren_in    (ren_in),
    .wdata_in  (wdata_in),
    .waddr_in  (waddr_in),
    .wen_in    (wen_in),
    .wmask_in  (wmask_in),
    .rclk      (rclk),
    .wclk      (wclk)
  );
endmodule

module fakeregfile_64x64 (
  output wire [63:0] rdata_out,
  input  wire [5:0]  raddr_in,
  input  wire        ren_in,
  input  wire [63:0] wdata_in,
  input  wire [5:0]  waddr_in,
  input  wire        wen_in,
  input  wire [63:0] wmask_in,
  input  wire        rclk,
  input  wire        wclk
);
  hmb_gls_regfile #(
    .BITS       (64),
    .WORD_DEPTH (64),
    .ADDR_WIDTH (6)
  ) u_array (
    .rdata_out (rdata_out),
    .raddr_in  (raddr_in),
    .ren_in    (ren_in),
    .wdata_in  (wdata_in),
    .waddr_in  (waddr_in),
    .wen_in    (wen_in),
    .wmask_in  (wmask_in),
    .rclk      (rclk),
    .wclk      (wclk)
  );
endmodule

module fakeregfile_128x64 (
  output wire [63:0] rdata_out,
  input  wire [6:0]  raddr_in,
  input  wire        ren_in,
  input  wire [63:0] wdata_in,
  input  wire [6:0]  waddr_in,
  input  wire        wen_in,
  input  wire [63:0] wmask_in,
  input  wire        rclk,
  input  wire        wclk
);
  hmb_gls_regfile #(
    .BITS       (64),
    .WORD_DEPTH (128),
    .ADDR_WIDTH (7)
  ) u_array (
    .rdata_out (rdata_out),
    .raddr_in  (raddr_in),
    .ren_in    (ren_in),
    .wdata_in  (wdata_in),
    .waddr_in  (waddr_in),
    .wen_in    (wen_in),
    .wmask_in  (wmask_in),
    .rclk      (rclk),
    .wclk      (wclk)
  );
endmodule
