// =============================================================================
// hmb_afail_if.sv : attributed fails from the tag history
// =============================================================================

interface hmb_afail_if #(
    parameter int unsigned NUM_SLOTS = 8
);
  import hmb_pkg::*;

  afail_t fail   [NUM_SLOTS];
  logic   tag_err[NUM_SLOTS];

  modport src(output fail, output tag_err);

  modport dst(input fail);

  modport err(input tag_err);
endinterface
