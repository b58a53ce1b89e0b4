// =============================================================================
// hmb_sched_pick.sv : ascending walk over a memory mask
// =============================================================================

module hmb_sched_pick
  import hmb_pkg::*;
#(
    parameter int unsigned WIDTH   = 256,
    parameter int unsigned GROUP_W = 16
) (
    input logic clk,
    input logic rst_n,

    // mask
    input  logic             load,
    input  logic [WIDTH-1:0] load_mask,
    input  logic             flush,
    output logic             changed,
    output logic             idle,

    // next memory
    output logic                out_valid,
    output logic [COLLAR_W-1:0] out_mem,
    input  logic                out_take
);

  // ===========================================================================
  // Parameters
  // ===========================================================================
  // The mask is walked a group at a time, so no path crosses more than
  // GROUP_W bits or NUM_GROUPS groups in one cycle.
  localparam int unsigned GROUP_BITS = (WIDTH < GROUP_W) ? WIDTH : GROUP_W;
  localparam int unsigned NUM_GROUPS = (WIDTH + GROUP_BITS - 1) / GROUP_BITS;
  localparam int unsigned BIT_IDX_W = (GROUP_BITS > 1) ? $clog2(GROUP_BITS) : 1;
  localparam int unsigned GROUP_IDX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned PAD_W = NUM_GROUPS * GROUP_BITS;
  localparam int unsigned GROUP_SLOTS = 2 ** GROUP_IDX_W;

  // the memory index is the group and bit index side by side
  if (NUM_GROUPS > 1 && (GROUP_BITS & (GROUP_BITS - 1)) != 0) begin : g_bad_group
    $error("hmb_sched_pick: group width must be a power of two");
  end

  // ===========================================================================
  // Loaded mask and groups left
  // ===========================================================================
  // The mask copy is read only for groups marked left, and by the compare
  // once a load has filled it, so it has no reset.
  logic [NUM_GROUPS-1:0][GROUP_BITS-1:0] mask_q;
  logic [NUM_GROUPS-1:0][GROUP_BITS-1:0] mask_in;
  logic                                  mask_valid_q;
  logic [NUM_GROUPS-1:0]                 left_q;
  logic [NUM_GROUPS-1:0]                 group_any;

  assign mask_in = PAD_W'(load_mask);

  // A group index past the last group reads an empty group, not x.
  logic [GROUP_SLOTS-1:0][GROUP_BITS-1:0] mask_in_slots;
  logic [GROUP_SLOTS-1:0][GROUP_BITS-1:0] mask_q_slots;

  assign mask_in_slots = (GROUP_SLOTS * GROUP_BITS)'(mask_in);
  assign mask_q_slots  = (GROUP_SLOTS * GROUP_BITS)'(mask_q);

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_any[g] = |mask_in[g];
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      mask_q <= mask_in;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_valid_q <= 1'b0;
    end else if (load) begin
      mask_valid_q <= 1'b1;
    end
  end

  // The compare spans the whole mask, so it is registered and reported one
  // cycle after the change. A compare made in a load cycle is dropped,
  // because that load has already taken the new mask.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      changed <= 1'b0;
    end else begin
      changed <= mask_valid_q && (mask_in != mask_q) && !load;
    end
  end

  // ===========================================================================
  // Group fetch and current group
  // ===========================================================================
  // A load takes the lowest group of the new mask at once. Later, the lowest
  // group left is fetched in the cycle the current group gives its last
  // memory, so a group boundary costs no cycle.
  logic                   load_found;
  logic [GROUP_IDX_W-1:0] load_group;
  logic [ GROUP_BITS-1:0] load_bits;
  logic [ NUM_GROUPS-1:0] load_left;

  logic                   fetch_found;
  logic [GROUP_IDX_W-1:0] fetch_group;
  logic                   fetch;
  logic [ GROUP_BITS-1:0] cur_bits;
  logic [GROUP_IDX_W-1:0] cur_group;
  logic                   cur_any;
  logic [  BIT_IDX_W-1:0] low_index;
  logic [ GROUP_BITS-1:0] cur_rest;
  logic                   out_free;
  logic                   step;

  hmb_sched_ffs #(
      .WIDTH  (NUM_GROUPS),
      .INDEX_W(GROUP_IDX_W)
  ) u_group (
      .mask (left_q),
      .found(fetch_found),
      .index(fetch_group)
  );

  hmb_sched_ffs #(
      .WIDTH  (NUM_GROUPS),
      .INDEX_W(GROUP_IDX_W)
  ) u_load_group (
      .mask (group_any),
      .found(load_found),
      .index(load_group)
  );

  assign load_bits = load_found ? mask_in_slots[load_group] : '0;
  assign load_left = group_any & ~(NUM_GROUPS'(load_found) << load_group);

  hmb_sched_ffs #(
      .WIDTH  (GROUP_BITS),
      .INDEX_W(BIT_IDX_W)
  ) u_bit (
      .mask (cur_bits),
      .found(cur_any),
      .index(low_index)
  );

  assign cur_rest = cur_bits & ~(GROUP_BITS'(1) << low_index);
  assign out_free = !out_valid || out_take;
  assign step     = cur_any && out_free;
  assign fetch    = fetch_found && (!cur_any || (step && (cur_rest == '0)));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      left_q <= '0;
    end else if (load) begin
      left_q <= load_left;
    end else if (fetch) begin
      left_q[fetch_group] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cur_bits <= '0;
    end else if (load) begin
      cur_bits <= load_bits;
    end else if (fetch) begin
      cur_bits <= mask_q_slots[fetch_group];
    end else if (step) begin
      cur_bits <= cur_rest;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      cur_group <= load_group;
    end else if (fetch) begin
      cur_group <= fetch_group;
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || flush || load) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= step || (out_valid && !out_take);
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      out_mem <= COLLAR_W'({cur_group, low_index});
    end
  end

  assign idle = (left_q == '0) && !cur_any && !out_valid;

endmodule
