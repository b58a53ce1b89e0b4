// =============================================================================
// hmb_tap_fsm.sv : IEEE 1149.1 TAP controller
// =============================================================================

module hmb_tap_fsm
  import hmb_tap_pkg::*;
(
    input  logic       tck,
    input  logic       rst_n,
    input  logic       tms,
    output tap_state_e state
);

  // ===========================================================================
  // Next state
  // ===========================================================================
  tap_state_e next;

  always_comb begin
    case (state)
      TAP_TEST_LOGIC_RESET: next = tms ? TAP_TEST_LOGIC_RESET : TAP_RUN_IDLE;
      TAP_RUN_IDLE:         next = tms ? TAP_SELECT_DR : TAP_RUN_IDLE;
      TAP_SELECT_DR:        next = tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       next = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         next = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         next = tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         next = tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         next = tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        next = tms ? TAP_SELECT_DR : TAP_RUN_IDLE;
      TAP_SELECT_IR:        next = tms ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       next = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         next = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         next = tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         next = tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         next = tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:        next = tms ? TAP_SELECT_DR : TAP_RUN_IDLE;
      default:              next = TAP_TEST_LOGIC_RESET;
    endcase
  end

  // ===========================================================================
  // State register
  // ===========================================================================
  always_ff @(posedge tck or negedge rst_n) begin
    if (!rst_n) begin
      state <= TAP_TEST_LOGIC_RESET;
    end else begin
      state <= next;
    end
  end

endmodule
