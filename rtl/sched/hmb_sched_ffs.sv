// =============================================================================
// hmb_sched_ffs.sv : lowest set bit of a mask, as a tree
// =============================================================================

module hmb_sched_ffs #(
    parameter int unsigned WIDTH   = 256,
    parameter int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [  WIDTH-1:0] mask,
    output logic               found,
    output logic [INDEX_W-1:0] index
);

  // ===========================================================================
  // Pairwise reduction
  // ===========================================================================
  // Level l holds one node per 2^l bits, and a node keeps its lower half when
  // that half has a bit set. The depth is log2(WIDTH) two-input muxes.
  localparam int unsigned LEVELS = INDEX_W;
  localparam int unsigned LEAVES = 1 << LEVELS;

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> level;

    logic [NODES-1:0]              node_found;
    logic [NODES-1:0][INDEX_W-1:0] node_index;

    if (level == 0) begin : g_leaf
      assign node_found = NODES'(mask);
      for (genvar leaf = 0; leaf < NODES; leaf++) begin : g_node
        assign node_index[leaf] = INDEX_W'(leaf);
      end
    end else begin : g_merge
      for (genvar node = 0; node < NODES; node++) begin : g_node
        assign node_found[node] = g_level[level-1].node_found[2*node] |
                                  g_level[level-1].node_found[2*node+1];
        assign node_index[node] = g_level[level-1].node_found[2*node]
                                ? g_level[level-1].node_index[2*node]
                                : g_level[level-1].node_index[2*node+1];
      end
    end
  end

  assign found = g_level[LEVELS].node_found[0];
  assign index = g_level[LEVELS].node_index[0];

endmodule
