// =============================================================================
// hmb_diag_if.sv : diagnosis stop, resume and fail log access
// =============================================================================

interface hmb_diag_if;
  import hmb_pkg::*;

  // scheduler to fail log and sequencer
  logic                         arm;
  logic                         resume;

  // register file to fail log
  logic        [FLOG_CNT_W-1:0] stop_n;

  // fail log to sequencer
  logic                         stop;

  // sequencer to scheduler
  logic                         stopped;

  // register file read port of the log
  logic                         rd_req;
  logic        [   FLOG_AW-1:0] rd_entry;
  logic                         rd_valid;
  flog_entry_t                  rd_data;
  logic        [     FLOG_AW:0] count;
  logic        [          15:0] dropped;

  modport sched(output arm, output resume, input stopped);

  modport seq(input arm, input resume, input stop, output stopped);

  modport flog(
      input arm,
      input resume,
      input stop_n,
      output stop,
      input rd_req,
      input rd_entry,
      output rd_valid,
      output rd_data,
      output count,
      output dropped
  );

  modport csr(
      output stop_n,
      output rd_req,
      output rd_entry,
      input rd_valid,
      input rd_data,
      input count,
      input dropped
  );
endinterface
