// =============================================================================
// hmb_run_if.sv : run command, configuration and status
// =============================================================================

interface hmb_run_if;
  import hmb_pkg::*;

  // register file to scheduler
  logic                                    cmd_valid;
  logic                                    cmd_open;
  opcode_e                                 cmd;
  logic    [MAX_COLLARS-1:0]               enable;
  logic    [   BUDGET_W-1:0]               budget;
  logic                                    abort_stop_en;

  // register port access to the repair register file in progress
  logic                                    rrf_access;

  // scheduler to register file
  logic                                    busy;
  logic                                    stopped;
  logic                                    done;
  logic                                    cmd_err;
  logic                                    weight_skip;
  logic    [MAX_COLLARS-1:0][STATUS_W-1:0] mem_status;
  logic    [           15:0]               cnt_pass;
  logic    [           15:0]               cnt_fail;
  logic    [           15:0]               cnt_repaired;
  logic    [           15:0]               cnt_irreparable;
  logic    [           31:0]               run_cycles;

  modport csr(
      output cmd_valid,
      output cmd_open,
      output cmd,
      output enable,
      output budget,
      output abort_stop_en,
      input busy,
      input stopped,
      input done,
      input cmd_err,
      input weight_skip,
      input mem_status,
      input cnt_pass,
      input cnt_fail,
      input cnt_repaired,
      input cnt_irreparable,
      input run_cycles
  );

  modport sched(
      input cmd_valid,
      input cmd,
      input enable,
      input budget,
      input abort_stop_en,
      input rrf_access,
      output busy,
      output stopped,
      output done,
      output cmd_err,
      output weight_skip,
      output mem_status,
      output cnt_pass,
      output cnt_fail,
      output cnt_repaired,
      output cnt_irreparable,
      output run_cycles
  );
endinterface
