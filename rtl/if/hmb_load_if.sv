// =============================================================================
// hmb_load_if.sv : chain load request and repair-done status
// =============================================================================

interface hmb_load_if;
  import hmb_pkg::*;

  logic req;
  logic busy;
  logic done;
  logic error;
  logic repair_done;
  logic rrf_ready;

  modport sched(
      output req,
      input busy,
      input done,
      input error,
      input repair_done,
      input rrf_ready
  );

  modport rdist(
      input req,
      output busy,
      output done,
      output error,
      output repair_done,
      input rrf_ready
  );

  modport rrf(output rrf_ready);

  modport mon(input busy, input error, input repair_done, input rrf_ready);
endinterface
