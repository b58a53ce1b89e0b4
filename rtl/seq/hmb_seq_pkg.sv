// =============================================================================
// hmb_seq_pkg.sv : element walker step tables and records
// =============================================================================

package hmb_seq_pkg;
  import hmb_pkg::*;

  // ===========================================================================
  // Walker steps
  // ===========================================================================
  typedef struct packed {
    logic              done;
    logic [ELEM_W-1:0] elem;
  } elem_ref_t;

  // One branch of a walker step. When the destination is a looping pause of
  // length zero, its loop decision is taken in the same step: the loop is
  // taken when fixed_take is set (fixed) or the counter is below limit.
  typedef struct packed {
    logic              zero_loop;
    logic              fixed;
    logic              fixed_take;
    logic [LOOP_W-1:0] limit;
    elem_ref_t         dest;
    elem_ref_t         again;
    elem_ref_t         after;
  } branch_t;

  typedef struct packed {
    branch_t loop;
    branch_t next;
  } step_t;

  // ===========================================================================
  // Element records
  // ===========================================================================
  typedef enum logic [1:0] {
    REC_OPS   = 2'd0,
    REC_PAUSE = 2'd1,
    REC_END   = 2'd2
  } rec_kind_e;

  typedef struct packed {
    rec_kind_e         kind;
    logic [ELEM_W-1:0] elem;
    logic [LOOP_W-1:0] loop;
    logic              down;
    logic              col_fast;
    bg_e               bg;
    logic              pause_one;
    logic [31:0]       ops;
  } rec_t;

  // First record of a program and the walker position behind it, so that a
  // slot issues its first operation in the cycle after the start. When the
  // program begins with a chain of looping zero-length pauses, there is no
  // first record (skip) and the walker starts at the first element instead.
  typedef struct packed {
    logic              skip;
    rec_t              first;
    elem_ref_t         next;
    logic [LOOP_W-1:0] next_loop;
  } launch_t;

endpackage
