// =============================================================================
// hmb_slot_if.sv : slot start, stop and release
// =============================================================================

interface hmb_slot_if #(
    parameter int unsigned NUM_SLOTS = 8
);
  import hmb_pkg::*;

  // scheduler to slot
  logic                        start         [NUM_SLOTS];
  logic      [   COLLAR_W-1:0] mem           [NUM_SLOTS];
  desc_t                       desc          [NUM_SLOTS];
  run_mode_e                   mode          [NUM_SLOTS];
  logic      [SPARE_CNT_W-1:0] rows_avail    [NUM_SLOTS];
  logic      [SPARE_CNT_W-1:0] cols_avail    [NUM_SLOTS];
  logic                        abort;
  logic                        abort_stop_en;

  // sequencer to scheduler
  logic                        busy          [NUM_SLOTS];
  logic                        end_sent      [NUM_SLOTS];

  // RA1 to sequencer
  logic                        halt          [NUM_SLOTS];

  // RA2 to scheduler
  logic                        released      [NUM_SLOTS];

  modport sched(
      output start,
      output mem,
      output desc,
      output mode,
      output rows_avail,
      output cols_avail,
      output abort,
      output abort_stop_en,
      input busy,
      input end_sent,
      input halt,
      input released
  );

  modport seq(
      input start,
      input mem,
      input desc,
      input mode,
      input abort,
      output busy,
      output end_sent,
      input halt
  );

  modport ra1(
      input start,
      input mem,
      input desc,
      input mode,
      input rows_avail,
      input cols_avail,
      input abort_stop_en,
      output halt
  );

  modport ra2(input start, input mem, input mode, output released);

  modport flog(input start, input mem, input mode);
endinterface
