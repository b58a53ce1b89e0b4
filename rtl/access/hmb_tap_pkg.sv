// =============================================================================
// hmb_tap_pkg.sv : TAP controller states and register fields
// =============================================================================

package hmb_tap_pkg;
  import hmb_pkg::*;

  // ===========================================================================
  // Controller states
  // ===========================================================================
  // IEEE 1149.1 reference encoding
  typedef enum logic [3:0] {
    TAP_EXIT2_DR         = 4'h0,
    TAP_EXIT1_DR         = 4'h1,
    TAP_SHIFT_DR         = 4'h2,
    TAP_PAUSE_DR         = 4'h3,
    TAP_SELECT_IR        = 4'h4,
    TAP_UPDATE_DR        = 4'h5,
    TAP_CAPTURE_DR       = 4'h6,
    TAP_SELECT_DR        = 4'h7,
    TAP_EXIT2_IR         = 4'h8,
    TAP_EXIT1_IR         = 4'h9,
    TAP_SHIFT_IR         = 4'hA,
    TAP_PAUSE_IR         = 4'hB,
    TAP_RUN_IDLE         = 4'hC,
    TAP_UPDATE_IR        = 4'hD,
    TAP_CAPTURE_IR       = 4'hE,
    TAP_TEST_LOGIC_RESET = 4'hF
  } tap_state_e;

  // ===========================================================================
  // Instruction register
  // ===========================================================================
  localparam logic [TAP_IR_W-1:0] IR_CAPTURE = 4'b0101;

  // ===========================================================================
  // REG_ACCESS data register
  // ===========================================================================
  localparam int unsigned WORD_W = 32;
  localparam int unsigned IDCODE_W = 32;
  localparam int unsigned RA_DATA = 0;
  localparam int unsigned RA_ADDR = 32;
  localparam int unsigned RA_READY = 32;
  localparam int unsigned RA_ERROR = 33;
  localparam int unsigned RA_WRITE = 44;
  localparam int unsigned RA_START = 45;

endpackage
