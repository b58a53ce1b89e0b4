// =============================================================================
// hmb_report_if.sv : per-memory analysis report
// =============================================================================

interface hmb_report_if;
  import hmb_pkg::*;

  logic                       valid;
  logic        [COLLAR_W-1:0] mem;
  mem_status_e                status;

  modport ra2(output valid, output mem, output status);

  modport sched(input valid, input mem, input status);
endinterface
