// =============================================================================
// hmb_report_if.sv : per-memory analysis report
// =============================================================================

interface hmb_report_if;
  import hmb_pkg::*;

  logic                       valid;
  logic        [COLLAR_W-1:0] mem;
  mem_status_e                status;
  logic                       abort;

  modport ra2(output valid, output mem, output status, input abort);

  modport sched(input valid, input mem, input status, output abort);
endinterface
