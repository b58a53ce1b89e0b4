// =============================================================================
// hmb_tb_pkg.sv : testbench fault table format
// =============================================================================

package hmb_tb_pkg;

  // ===========================================================================
  // Fault kinds
  // ===========================================================================
  typedef enum logic [2:0] {
    F_SA0     = 3'd0,
    F_SA1     = 3'd1,
    F_TF_UP   = 3'd2,
    F_TF_DOWN = 3'd3,
    F_CF_INV  = 3'd4,
    F_CF_ID   = 3'd5,
    F_AF_MAP  = 3'd6
  } fault_kind_e;

  // ===========================================================================
  // Fault table entry
  // ===========================================================================
  // Words are physical: the logical address for the main array, then the
  // spare rows (WORDS + spare * MUX_N + position). Bits are cell bits: the
  // memory's IOs, then spare IO j at WIDTH + j.
  typedef struct packed {
    logic        valid;
    fault_kind_e kind;
    logic [14:0] word;
    logic [7:0]  bit_index;
    logic [14:0] aggr_word;
    logic [7:0]  aggr_bit;
    logic        trigger;
    logic        value;
    logic [14:0] target;
  } fault_t;

  localparam int unsigned FAULT_W = $bits(fault_t);

endpackage
