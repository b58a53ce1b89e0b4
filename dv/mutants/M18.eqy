# =============================================================================
# M18.eqy : RA2 searched flag reset value on the reduced packages
# =============================================================================
# run.py links gold/ to the unmutated copy and gate/ to the mutated one, and
# writes the reduced packages of reduce.py to reduced/.

[gold]
read_slang reduced/hmb_pkg.sv reduced/hmb_build_pkg.sv gold/rtl/if/hmb_slot_if.sv gold/rtl/if/hmb_fault_if.sv gold/rtl/if/hmb_report_if.sv gold/rtl/if/hmb_rrf_if.sv reduced/hmb_ra2_pkg.sv gold/rtl/ra2/hmb_ra2_eval.sv gold/rtl/ra2/hmb_ra2_wb.sv gold/rtl/ra2/hmb_ra2.sv gold/dv/mutants/hmb_ra2_eqy.sv --top hmb_ra2_eqy

[gate]
read_slang -D HMB_EQY_GATE reduced/hmb_pkg.sv reduced/hmb_build_pkg.sv gate/rtl/if/hmb_slot_if.sv gate/rtl/if/hmb_fault_if.sv gate/rtl/if/hmb_report_if.sv gate/rtl/if/hmb_rrf_if.sv reduced/hmb_ra2_pkg.sv gate/rtl/ra2/hmb_ra2_eval.sv gate/rtl/ra2/hmb_ra2_wb.sv gate/rtl/ra2/hmb_ra2.sv gold/dv/mutants/hmb_ra2_eqy.sv --top hmb_ra2_eqy

[script]
prep -top hmb_ra2_eqy
flatten
memory

# The search flag, the search limit, the emit registers loaded from the flag
# and every net built from them stay unmatched. The block temporaries
# (u_ra2.$N) go with them, because those of the line emission are built from
# the emit registers. The probes of hmb_ra2_eqy.sv are matched in their place.
[match *]
gold-nomatch u_ra2.searched
gold-nomatch u_ra2.search_limit
gold-nomatch u_ra2.g_eval*.u_eval.limit
gold-nomatch u_ra2.g_eval*.u_eval.give_up
gold-nomatch u_ra2.verdict
gold-nomatch u_ra2.solvable
gold-nomatch u_ra2.emit_covered
gold-nomatch u_ra2.emit_order
gold-nomatch u_ra2.emit_pending
gold-nomatch u_ra2.emit_from_search
gold-nomatch u_ra2.emit_pick
gold-nomatch u_ra2.emit_col
gold-nomatch u_ra2.emit_done
gold-nomatch u_ra2.emit_row
gold-nomatch u_ra2.emit_io
gold-nomatch u_ra2.emit_rows_left
gold-nomatch u_ra2.\$*
gate-nomatch u_ra2.searched
gate-nomatch u_ra2.search_limit
gate-nomatch u_ra2.g_eval*.u_eval.limit
gate-nomatch u_ra2.g_eval*.u_eval.give_up
gate-nomatch u_ra2.verdict
gate-nomatch u_ra2.solvable
gate-nomatch u_ra2.emit_covered
gate-nomatch u_ra2.emit_order
gate-nomatch u_ra2.emit_pending
gate-nomatch u_ra2.emit_from_search
gate-nomatch u_ra2.emit_pick
gate-nomatch u_ra2.emit_col
gate-nomatch u_ra2.emit_done
gate-nomatch u_ra2.emit_row
gate-nomatch u_ra2.emit_io
gate-nomatch u_ra2.emit_rows_left
gate-nomatch u_ra2.\$*

# one partition for the whole unit instead of one per net
[collect *]
group *

[strategy sat]
use sat
depth 4
