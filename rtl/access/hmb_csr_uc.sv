// =============================================================================
// hmb_csr_uc.sv : microcode store port of the register file
// =============================================================================

module hmb_csr_uc
  import hmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // request taken for UC_OPS or UC_CTRL
    input logic              uc_access,
    input logic              req_write,
    input logic              req_tap,
    input logic [ELEM_W-1:0] req_elem,
    input logic              req_word,
    input logic [      31:0] req_wdata,
    input logic [       3:0] req_wstrb,

    // microcode store
    hmb_uc_if.csr uc,

    // command release
    output logic ready,
    output logic program_ok,

    // store read
    output logic        read,
    output logic        reading,
    output logic        done,
    output logic        done_tap,
    output logic [31:0] done_word
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned STRB_W = WORD_W / 8;

  // ===========================================================================
  // Store port registers
  // ===========================================================================
  // Every signal to the sequencer comes from a register and the sequencer
  // registers its readback, so no path runs from here through the store and
  // back within a cycle. The sequencer merges the write strobes itself and
  // writes the store in the cycle after the write is taken. A read samples
  // the readback two cycles after it is taken.
  logic              uc_we_q;
  logic              uc_read_q;
  logic              uc_done_q;
  logic              uc_tap_q;
  logic [ELEM_W-1:0] uc_elem_q;
  logic              uc_word_q;
  logic [WORD_W-1:0] uc_wdata_q;
  logic [STRB_W-1:0] uc_strb_q;

  assign read = uc_access & ~req_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uc_we_q    <= 1'b0;
      uc_read_q  <= 1'b0;
      uc_done_q  <= 1'b0;
      uc_tap_q   <= 1'b0;
      uc_elem_q  <= '0;
      uc_word_q  <= 1'b0;
      uc_wdata_q <= '0;
      uc_strb_q  <= '0;
    end else begin
      uc_we_q   <= uc_access & req_write;
      uc_read_q <= read;
      uc_done_q <= uc_read_q;
      if (uc_access) begin
        uc_tap_q   <= req_tap;
        uc_elem_q  <= req_elem;
        uc_word_q  <= req_word;
        uc_wdata_q <= req_wdata;
        uc_strb_q  <= req_wstrb;
      end
    end
  end

  assign uc.we      = uc_we_q;
  assign uc.elem    = uc_elem_q;
  assign uc.word    = uc_word_q;
  assign uc.wdata   = uc_wdata_q;
  assign uc.strb    = uc_strb_q;

  // ===========================================================================
  // Store read
  // ===========================================================================
  assign reading    = uc_read_q;
  assign done       = uc_done_q;
  assign done_tap   = uc_tap_q;
  assign done_word  = uc.rdata;

  // ===========================================================================
  // Command release
  // ===========================================================================
  // A command is sent when the tables will be current in the cycle it
  // reaches the scheduler. The sequencer's ready_next cannot see a write
  // still on its way, so that write holds the command in the register file.
  assign ready      = uc.ready_next & ~uc_we_q;
  assign program_ok = uc.program_ok;

  // the current-table flag serves the checkers only
  logic unused_ready;
  assign unused_ready = uc.ready;

endmodule
