// =============================================================================
// hmb_ra1_rank.sv : one-hot select of the first set bits
// =============================================================================

module hmb_ra1_rank #(
    parameter int unsigned WIDTH = 36,
    parameter int unsigned RANKS = 4
) (
    input  logic [WIDTH-1:0]            bits,
    output logic [RANKS-1:0][WIDTH-1:0] select
);

  // ===========================================================================
  // Prefix counts
  // ===========================================================================
  // Counts are thermometer codes saturated at RANKS (bit k-1 set for a count
  // of k or more) and combined in a Sklansky prefix network, so the depth is
  // log2 of WIDTH merges of a few gates each.
  localparam int unsigned LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  typedef logic [RANKS-1:0] therm_t;

  function automatic therm_t merge(input therm_t low, input therm_t high);
    logic   [RANKS:0] a;
    logic   [RANKS:0] b;
    therm_t           sum;
    a = {low, 1'b1};
    b = {high, 1'b1};
    for (int k = 1; k <= RANKS; k++) begin
      sum[k-1] = 1'b0;
      for (int i = 0; i <= k; i++) begin
        sum[k-1] = sum[k-1] || (a[i] && b[k-i]);
      end
    end
    return sum;
  endfunction

  therm_t prefix[LEVELS+1][WIDTH];

  always_comb begin
    for (int e = 0; e < WIDTH; e++) begin
      prefix[0][e] = therm_t'(bits[e]);
    end
    for (int l = 0; l < LEVELS; l++) begin
      for (int e = 0; e < WIDTH; e++) begin
        if (((e >> l) & 1) == 1) begin
          prefix[l+1][e] = merge(prefix[l][((e>>l)<<l)-1], prefix[l][e]);
        end else begin
          prefix[l+1][e] = prefix[l][e];
        end
      end
    end
  end

  // ===========================================================================
  // Selects
  // ===========================================================================
  always_comb begin
    logic [RANKS:0] below;

    for (int e = 0; e < WIDTH; e++) begin
      below = (e == 0) ? (RANKS + 1)'(1) : {prefix[LEVELS][e-1], 1'b1};
      for (int k = 0; k < RANKS; k++) begin
        select[k][e] = bits[e] && below[k] && !below[k+1];
      end
    end
  end

endmodule
