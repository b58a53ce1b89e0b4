// =============================================================================
// hmb_sync.sv : two-flop synchronizer
// =============================================================================

module hmb_sync #(
    parameter int unsigned WIDTH       = 1,
    parameter logic        RESET_VALUE = 1'b0,
    parameter bit          ASYNC_RESET = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  // ===========================================================================
  // Synchronizer stages
  // ===========================================================================
  // With ASYNC_RESET and d tied high the wrapper is a reset synchronizer:
  // q falls with rst_n and rises on the second clock edge after rst_n.
  logic [WIDTH-1:0] meta;

  if (ASYNC_RESET) begin : g_async
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        meta <= {WIDTH{RESET_VALUE}};
        q    <= {WIDTH{RESET_VALUE}};
      end else begin
        meta <= d;
        q    <= meta;
      end
    end
  end else begin : g_sync
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        meta <= {WIDTH{RESET_VALUE}};
        q    <= {WIDTH{RESET_VALUE}};
      end else begin
        meta <= d;
        q    <= meta;
      end
    end
  end

endmodule
