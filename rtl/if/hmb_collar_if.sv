// =============================================================================
// hmb_collar_if.sv : one collar's test hop, chain segment and release
// =============================================================================

interface hmb_collar_if;
  import hmb_pkg::*;

  cmd_t  cmd;
  fail_t fail;
  logic  chain_shift;
  logic  chain_si;
  logic  chain_so;
  logic  repair_done;

  modport collar(
      input cmd,
      output fail,
      input chain_shift,
      input chain_si,
      output chain_so,
      input repair_done
  );

  modport top(
      output cmd,
      input fail,
      output chain_shift,
      output chain_si,
      input chain_so,
      output repair_done
  );
endinterface
