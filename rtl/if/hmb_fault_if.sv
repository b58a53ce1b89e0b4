// =============================================================================
// hmb_fault_if.sv : versioned fault state from RA1 slices to RA2
// =============================================================================

interface hmb_fault_if #(
    parameter int unsigned NUM_SLOTS = 8
);
  import hmb_pkg::*;

  fault_state_t state[NUM_SLOTS];
  logic         take [NUM_SLOTS];

  modport ra1(output state, input take);

  modport ra2(input state, output take);
endinterface
