// =============================================================================
// hmb_ra1_pick.sv : first set positions of merged index lists
// =============================================================================

module hmb_ra1_pick #(
    parameter int unsigned LISTS   = 16,
    parameter int unsigned SLOTS   = 4,
    parameter int unsigned INDEX_W = 8,
    parameter int unsigned COUNT_W = 3
) (
    input  logic [  LISTS-1:0][COUNT_W-1:0]              in_count,
    input  logic [  LISTS-1:0][  SLOTS-1:0][INDEX_W-1:0] in_index,
    output logic [COUNT_W-1:0]                           out_count,
    output logic [  SLOTS-1:0][INDEX_W-1:0]              out_index
);

  // ===========================================================================
  // Balanced merge tree
  // ===========================================================================
  // Counts saturate at SLOTS + 1, which reads as more than SLOTS entries. Node
  // n holds the merge of nodes 2n and 2n + 1, and the leaves sit at LEAVES and
  // above, so the tree depth is log2 of the list count.
  localparam int unsigned LEVELS = (LISTS > 1) ? $clog2(LISTS) : 1;
  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam int unsigned COUNT_MAX = SLOTS + 1;

  logic [COUNT_W-1:0]              node_count[2*LEAVES];
  logic [  SLOTS-1:0][INDEX_W-1:0] node_index[2*LEAVES];

  always_comb begin
    logic [COUNT_W:0] sum;

    for (int n = 0; n < 2 * LEAVES; n++) begin
      node_count[n] = '0;
      node_index[n] = '0;
    end

    for (int leaf = 0; leaf < LISTS; leaf++) begin
      node_count[LEAVES+leaf] = in_count[leaf];
      node_index[LEAVES+leaf] = in_index[leaf];
    end

    for (int n = LEAVES - 1; n > 0; n--) begin
      sum = {1'b0, node_count[2*n]} + {1'b0, node_count[2*n+1]};
      node_count[n] = (sum > (COUNT_W + 1)'(COUNT_MAX)) ? COUNT_W'(COUNT_MAX) : sum[COUNT_W-1:0];

      for (int s = 0; s < SLOTS; s++) begin
        node_index[n][s] = node_index[2*n][s];
        for (int k = 0; k <= s; k++) begin
          if (node_count[2*n] == COUNT_W'(k)) begin
            node_index[n][s] = node_index[2*n+1][s-k];
          end
        end
      end
    end
  end

  assign out_count = node_count[1];
  assign out_index = node_index[1];

endmodule
