// =============================================================================
// hmb_tbus_delay.sv : fixed register stages of the test bus
// =============================================================================

module hmb_tbus_delay #(
    parameter int unsigned CTRL_W = 1,
    parameter int unsigned DATA_W = 1,
    parameter int unsigned DEPTH  = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [CTRL_W-1:0] in_ctrl,
    input  logic [DATA_W-1:0] in_data,
    output logic [CTRL_W-1:0] out_ctrl,
    output logic [DATA_W-1:0] out_data
);

  if (DEPTH == 0) begin : g_wire
    // clock and reset stay on the ports so every hop has the same shape
    logic unused_clock;

    assign unused_clock = clk ^ rst_n;
    assign out_ctrl     = in_ctrl;
    assign out_data     = in_data;
  end else begin : g_stages
    // Only the control bits are reset. The data bits have no meaning while
    // their control bits are clear, and every reader qualifies them.
    logic [DEPTH-1:0][CTRL_W-1:0] ctrl_q;
    logic [DEPTH-1:0][DATA_W-1:0] data_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ctrl_q <= '0;
      end else begin
        ctrl_q[0] <= in_ctrl;
        for (int k = 1; k < DEPTH; k++) begin
          ctrl_q[k] <= ctrl_q[k-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      data_q[0] <= in_data;
      for (int k = 1; k < DEPTH; k++) begin
        data_q[k] <= data_q[k-1];
      end
    end

    assign out_ctrl = ctrl_q[DEPTH-1];
    assign out_data = data_q[DEPTH-1];
  end

endmodule
