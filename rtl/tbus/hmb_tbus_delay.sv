// =============================================================================
// hmb_tbus_delay.sv : fixed register stages of the test bus
// =============================================================================

module hmb_tbus_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  if (DEPTH == 0) begin : g_wire
    // clock and reset stay on the ports so every hop has the same shape
    logic unused_clock;

    assign unused_clock = clk ^ rst_n;
    assign out_data     = in_data;
  end else begin : g_stages
    logic [DEPTH-1:0][WIDTH-1:0] stage_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_q <= '0;
      end else begin
        stage_q[0] <= in_data;
        for (int k = 1; k < DEPTH; k++) begin
          stage_q[k] <= stage_q[k-1];
        end
      end
    end

    assign out_data = stage_q[DEPTH-1];
  end

endmodule
