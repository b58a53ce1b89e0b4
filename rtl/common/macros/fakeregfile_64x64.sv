// =============================================================================
// fakeregfile_64x64.sv : simulation model of the ASAP7 register file macro
// =============================================================================

// Timing-free model for simulation only. Synthesis reads the Liberty view.
module fakeregfile_64x64 #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned ADDR_W = 6
) (
    input logic rclk,
    input logic wclk,

    // write port
    input logic              wen_in,
    input logic [ADDR_W-1:0] waddr_in,
    input logic [ WIDTH-1:0] wdata_in,
    input logic [ WIDTH-1:0] wmask_in,

    // read port
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      for (int b = 0; b < WIDTH; b++) begin
        if (wmask_in[b]) begin
          mem[waddr_in][b] <= wdata_in[b];
        end
      end
    end
  end

  // A read on the write edge returns the old word. Without a read the output
  // goes unknown, so a user that samples it late is caught.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
