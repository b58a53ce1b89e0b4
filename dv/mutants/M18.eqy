# =============================================================================
# M18.eqy : RA2 searched flag reset value on the reduced packages
# =============================================================================
# run.py links gold/ to the unmutated copy and gate/ to the mutated one, and
# writes the reduced packages of reduce.py to reduced/.

[gold]
read_slang reduced/hmb_pkg.sv reduced/hmb_build_pkg.sv gold/rtl/if/hmb_slot_if.sv gold/rtl/if/hmb_fault_if.sv gold/rtl/if/hmb_report_if.sv gold/rtl/if/hmb_rrf_if.sv reduced/hmb_ra2_pkg.sv gold/rtl/ra2/hmb_ra2_eval.sv gold/rtl/ra2/hmb_ra2_wb.sv gold/rtl/ra2/hmb_ra2.sv gold/dv/mutants/hmb_ra2_eqy.sv --top hmb_ra2_eqy

[gate]
read_slang reduced/hmb_pkg.sv reduced/hmb_build_pkg.sv gate/rtl/if/hmb_slot_if.sv gate/rtl/if/hmb_fault_if.sv gate/rtl/if/hmb_report_if.sv gate/rtl/if/hmb_rrf_if.sv reduced/hmb_ra2_pkg.sv gate/rtl/ra2/hmb_ra2_eval.sv gate/rtl/ra2/hmb_ra2_wb.sv gate/rtl/ra2/hmb_ra2.sv gold/dv/mutants/hmb_ra2_eqy.sv --top hmb_ra2_eqy

[script]
prep -top hmb_ra2_eqy
flatten
memory

# The searched flag, the solver state and every net built from either stay
# unmatched, so that the flag is judged only in the states that read it and
# no partition takes a net of the solver state as a free input. The flag can
# differ in the idle state for any number of cycles, so the last strategy is
# PDR.
[match *]
gold-nomatch *searched
gold-nomatch *solve_state
gold-nomatch *verdict
gold-nomatch *solvable
gold-nomatch *result_valid
gold-nomatch *solve_free
gold-nomatch *take_en
gold-nomatch *take_vec
gold-nomatch *released_vec
gold-nomatch *search_start
gold-nomatch *search_stop
gold-nomatch *u_wb.job_valid
gold-nomatch *u_eval.start
gold-nomatch *u_eval.stop
gate-nomatch *searched
gate-nomatch *solve_state
gate-nomatch *verdict
gate-nomatch *solvable
gate-nomatch *result_valid
gate-nomatch *solve_free
gate-nomatch *take_en
gate-nomatch *take_vec
gate-nomatch *released_vec
gate-nomatch *search_start
gate-nomatch *search_stop
gate-nomatch *u_wb.job_valid
gate-nomatch *u_eval.start
gate-nomatch *u_eval.stop

[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc yices

[strategy pdr]
use sby
engine abc pdr
