// =============================================================================
// hmb_fuse_if.sv : fuse controller commands and status
// =============================================================================

interface hmb_fuse_if;
  import hmb_pkg::*;

  // scheduler to fuse controller
  logic                  sense_start;
  logic                  prog_start;
  logic                  abort;

  // fuse controller to scheduler and distribution
  logic                  busy;
  logic                  done;
  logic                  sensed;

  // fuse controller to register file
  logic                  err;
  logic [FUSE_CNT_W-1:0] next_rec;
  logic [FUSE_CNT_W-1:0] bad_recs;

  modport sched(output sense_start, output prog_start, output abort, input busy, input done);

  modport fuse(
      input sense_start,
      input prog_start,
      input abort,
      output busy,
      output done,
      output sensed,
      output err,
      output next_rec,
      output bad_recs
  );

  modport rdist(input sensed);

  modport csr(input err, input next_rec, input bad_recs);
endinterface
