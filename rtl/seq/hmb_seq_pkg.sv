// =============================================================================
// hmb_seq_pkg.sv : element walker step tables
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

endpackage
