// =============================================================================
// hmb_rdist_chain_eqy.sv : every repair chain streamer for eqy proofs
// =============================================================================

module hmb_rdist_chain_eqy
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     start,
    output logic      [NUM_CHAINS-1:0]               finished,
    output logic      [NUM_CHAINS-1:0]               mismatch,
    output logic      [NUM_CHAINS-1:0]               fetch_req,
    output logic      [NUM_CHAINS-1:0][COLLAR_W-1:0] fetch_addr,
    input  logic      [NUM_CHAINS-1:0]               fetch_take,
    input  logic      [NUM_CHAINS-1:0]               word_valid,
    input  rrf_word_t                                word,
    output logic      [NUM_CHAINS-1:0]               shift_one,
    output logic      [NUM_CHAINS-1:0]               shift_zero,
    input  logic      [NUM_CHAINS-1:0]               tail
);

  // Collar image registers and the tail sample take the head only while the
  // chain shifts, so the chain pins are compared as the bit shifted in.
  for (genvar k = 0; k < NUM_CHAINS; k++) begin : g_chain
    logic shift;
    logic head;
    logic one;
    logic zero;

    assign one           = shift & head;
    assign zero          = shift & ~head;
    assign shift_one[k]  = one;
    assign shift_zero[k] = zero;

    hmb_rdist_chain #(
        .CHAIN(k)
    ) u_chain (
        .clk       (clk),
        .rst_n     (rst_n),
        .start     (start),
        .finished  (finished[k]),
        .mismatch  (mismatch[k]),
        .fetch_req (fetch_req[k]),
        .fetch_addr(fetch_addr[k]),
        .fetch_take(fetch_take[k]),
        .word_valid(word_valid[k]),
        .word      (word),
        .shift     (shift),
        .head      (head),
        .tail      (tail[k])
    );
  end

endmodule
