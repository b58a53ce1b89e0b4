// =============================================================================
// hmb_collar_bus_if.sv : per-collar command and fail hops
// =============================================================================

interface hmb_collar_bus_if #(
    parameter int unsigned NUM_COLLARS = 16
);
  import hmb_pkg::*;

  cmd_t  cmd [NUM_COLLARS];
  fail_t fail[NUM_COLLARS];

  modport bus(output cmd, input fail);

  modport collars(input cmd, output fail);
endinterface
