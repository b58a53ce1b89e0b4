// =============================================================================
// hmb_ra1_extract.sv : fail word capture and bit index extraction
// =============================================================================

module hmb_ra1_extract
  import hmb_pkg::*;
#(
    parameter int unsigned PORTS   = SPARE_COLS,
    parameter int unsigned COUNT_W = 3
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  afail_t                         fail_in,
    output logic                           out_valid,
    output logic                           out_last,
    output logic   [  ROW_W-1:0]           out_row,
    output logic   [COUNT_W-1:0]           out_count,
    output logic   [  PORTS-1:0][IO_W-1:0] out_index
);

  localparam int unsigned GROUP_W = 16;
  localparam int unsigned GROUPS = DATA_W / GROUP_W;

  // ===========================================================================
  // Capture stage
  // ===========================================================================
  logic              capture_valid;
  logic              capture_last;
  logic [ ROW_W-1:0] capture_row;
  logic [DATA_W-1:0] capture_bits;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      capture_valid <= 1'b0;
      capture_last  <= 1'b0;
    end else begin
      capture_valid <= fail_in.valid;
      capture_last  <= fail_in.last;
    end
  end

  always_ff @(posedge clk) begin
    capture_row  <= fail_in.where.row;
    capture_bits <= fail_in.bits;
  end

  // ===========================================================================
  // Group stage
  // ===========================================================================
  logic [GROUPS-1:0][COUNT_W-1:0]           group_count;
  logic [GROUPS-1:0][  PORTS-1:0][IO_W-1:0] group_index;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic [GROUP_W-1:0][COUNT_W-1:0]           leaf_count;
    logic [GROUP_W-1:0][  PORTS-1:0][IO_W-1:0] leaf_index;

    for (genvar b = 0; b < GROUP_W; b++) begin : g_leaf
      assign leaf_count[b] = COUNT_W'(capture_bits[g*GROUP_W+b]);
      assign leaf_index[b] = (PORTS * IO_W)'(g * GROUP_W + b);
    end

    hmb_ra1_pick #(
        .LISTS  (GROUP_W),
        .SLOTS  (PORTS),
        .INDEX_W(IO_W),
        .COUNT_W(COUNT_W)
    ) u_pick (
        .in_count (leaf_count),
        .in_index (leaf_index),
        .out_count(group_count[g]),
        .out_index(group_index[g])
    );
  end

  logic                                     group_valid;
  logic                                     group_last;
  logic [ ROW_W-1:0]                        group_row;
  logic [GROUPS-1:0][COUNT_W-1:0]           group_count_q;
  logic [GROUPS-1:0][  PORTS-1:0][IO_W-1:0] group_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      group_valid <= 1'b0;
      group_last  <= 1'b0;
    end else begin
      group_valid <= capture_valid;
      group_last  <= capture_last;
    end
  end

  always_ff @(posedge clk) begin
    group_row     <= capture_row;
    group_count_q <= group_count;
    group_index_q <= group_index;
  end

  // ===========================================================================
  // Merge stage
  // ===========================================================================
  logic [COUNT_W-1:0]           merge_count;
  logic [  PORTS-1:0][IO_W-1:0] merge_index;

  hmb_ra1_pick #(
      .LISTS  (GROUPS),
      .SLOTS  (PORTS),
      .INDEX_W(IO_W),
      .COUNT_W(COUNT_W)
  ) u_merge (
      .in_count (group_count_q),
      .in_index (group_index_q),
      .out_count(merge_count),
      .out_index(merge_index)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid <= 1'b0;
      out_last  <= 1'b0;
    end else begin
      out_valid <= group_valid;
      out_last  <= group_last;
    end
  end

  always_ff @(posedge clk) begin
    out_row   <= group_row;
    out_count <= merge_count;
    out_index <= merge_index;
  end

endmodule
