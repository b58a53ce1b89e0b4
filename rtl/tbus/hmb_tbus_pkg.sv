// =============================================================================
// hmb_tbus_pkg.sv : test bus fail word widths
// =============================================================================

package hmb_tbus_pkg;
  import hmb_pkg::*;
  import hmb_build_pkg::*;

  // Widest memory of collars first to first + count - 1. It starts at 1 to
  // avoid empty vectors, and the other descriptor fields are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned widest_collar(input int unsigned first, input int unsigned count);
    int unsigned widest;
    desc_t       desc;
    widest = 1;
    for (int unsigned id = first; id < first + count && id < NUM_COLLARS; id++) begin
      desc = desc_of(COLLAR_W'(id));
      if (int'(desc.width) > widest) widest = int'(desc.width);
    end
    return widest;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
