// =============================================================================
// fakeram7_256x34.sv : simulation model of the ASAP7 single-port RAM macro
// =============================================================================

// Timing-free model for simulation only. Synthesis reads the Liberty view.
module fakeram7_256x34 #(
    parameter int unsigned WIDTH  = 34,
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned ADDR_W = 8
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // The output goes unknown on a write and without access, so a user that
  // samples it other than after a read is caught.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
