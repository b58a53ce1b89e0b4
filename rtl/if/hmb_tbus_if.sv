// =============================================================================
// hmb_tbus_if.sv : slot command lanes and fail lanes
// =============================================================================

interface hmb_tbus_if #(
    parameter int unsigned NUM_SLOTS = 8
);
  import hmb_pkg::*;

  cmd_t  cmd [NUM_SLOTS];
  fail_t fail[NUM_SLOTS];

  modport ctrl(output cmd, input fail);

  modport bus(input cmd, output fail);
endinterface
