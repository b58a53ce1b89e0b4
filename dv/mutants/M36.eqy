# =============================================================================
# M36.eqy : fail log read-hold reset value against the unmutated file
# =============================================================================
# run.py links gold/ to the unmutated copy and gate/ to the mutated one.

[gold]
read_slang gold/rtl/pkg/hmb_pkg.sv gold/rtl/build/test/hmb_build_pkg.sv gold/rtl/if/hmb_slot_if.sv gold/rtl/if/hmb_afail_if.sv gold/rtl/if/hmb_diag_if.sv gold/rtl/common/hmb_ram_1r1w.sv gold/rtl/flog/hmb_flog.sv gold/dv/mutants/hmb_flog_eqy.sv --top hmb_flog_eqy

[gate]
read_slang gate/rtl/pkg/hmb_pkg.sv gate/rtl/build/test/hmb_build_pkg.sv gate/rtl/if/hmb_slot_if.sv gate/rtl/if/hmb_afail_if.sv gate/rtl/if/hmb_diag_if.sv gate/rtl/common/hmb_ram_1r1w.sv gate/rtl/flog/hmb_flog.sv gold/dv/mutants/hmb_flog_eqy.sv --top hmb_flog_eqy

[script]
prep -top hmb_flog_eqy
flatten
memory -nomap

# The read hold register and the raw read data stay unmatched, so that the
# hold bit is proved equal in every cycle in which the read data is taken.
[match *]
gold-nomatch *rd_held_q
gold-nomatch diag.rd_data
gold-nomatch *.diag.rd_data
gate-nomatch *rd_held_q
gate-nomatch diag.rd_data
gate-nomatch *.diag.rd_data

# one partition for the whole log instead of one per net
[collect *]
group *

[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc yices
