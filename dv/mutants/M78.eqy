# =============================================================================
# M78.eqy : RA2 evaluator run flag reset value on the reduced packages
# =============================================================================
# run.py links gold/ to the unmutated copy and gate/ to the mutated one, and
# writes the reduced packages of reduce.py to reduced/.

[gold]
read_slang -D HMB_EQY_EVAL_FREE reduced/hmb_pkg.sv reduced/hmb_build_pkg.sv gold/rtl/if/hmb_slot_if.sv gold/rtl/if/hmb_fault_if.sv gold/rtl/if/hmb_report_if.sv gold/rtl/if/hmb_rrf_if.sv reduced/hmb_ra2_pkg.sv gold/rtl/ra2/hmb_ra2_eval.sv gold/rtl/ra2/hmb_ra2_wb.sv gold/rtl/ra2/hmb_ra2.sv gold/dv/mutants/hmb_ra2_eqy.sv --top hmb_ra2_eqy

[gate]
read_slang -D HMB_EQY_GATE -D HMB_EQY_EVAL_FREE reduced/hmb_pkg.sv reduced/hmb_build_pkg.sv gate/rtl/if/hmb_slot_if.sv gate/rtl/if/hmb_fault_if.sv gate/rtl/if/hmb_report_if.sv gate/rtl/if/hmb_rrf_if.sv reduced/hmb_ra2_pkg.sv gate/rtl/ra2/hmb_ra2_eval.sv gate/rtl/ra2/hmb_ra2_wb.sv gate/rtl/ra2/hmb_ra2.sv gold/dv/mutants/hmb_ra2_eqy.sv --top hmb_ra2_eqy

[script]
prep -top hmb_ra2_eqy
flatten
memory

# The evaluators, the merge built from them, the verdict, the emit ordering
# and the column choice of the line emission stay unmatched, and so do the
# block temporaries (u_ra2.$N), some of which the merge builds. The probes of
# hmb_ra2_eqy.sv are matched in their place. An evaluator runs after reset on
# the gate side until its orderings end, so the probes show the evaluators
# only in a search and their best orderings only while the merge reads them.
[match *]
gold-nomatch u_ra2.g_eval*
gold-nomatch u_ra2.eval_busy
gold-nomatch u_ra2.eval_found
gold-nomatch u_ra2.eval_steps
gold-nomatch u_ra2.eval_order
gold-nomatch u_ra2.eval_key
gold-nomatch u_ra2.key_below
gold-nomatch u_ra2.winner
gold-nomatch u_ra2.any_found
gold-nomatch u_ra2.win_order
gold-nomatch u_ra2.verdict
gold-nomatch u_ra2.solvable
gold-nomatch u_ra2.emit_order
gold-nomatch u_ra2.emit_col
gold-nomatch u_ra2.\$*
gate-nomatch u_ra2.g_eval*
gate-nomatch u_ra2.eval_busy
gate-nomatch u_ra2.eval_found
gate-nomatch u_ra2.eval_steps
gate-nomatch u_ra2.eval_order
gate-nomatch u_ra2.eval_key
gate-nomatch u_ra2.key_below
gate-nomatch u_ra2.winner
gate-nomatch u_ra2.any_found
gate-nomatch u_ra2.win_order
gate-nomatch u_ra2.verdict
gate-nomatch u_ra2.solvable
gate-nomatch u_ra2.emit_order
gate-nomatch u_ra2.emit_col
gate-nomatch u_ra2.\$*

# one partition for the whole unit instead of one per net
[collect *]
group *

[strategy sat]
use sat
depth 4
