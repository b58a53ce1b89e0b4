# =============================================================================
# M17.eqy : RRF write enable reset value against the unmutated file
# =============================================================================
# run.py links gold/ to the unmutated copy and gate/ to the mutated one.

[gold]
read_slang gold/rtl/pkg/hmb_pkg.sv gold/rtl/build/test/hmb_build_pkg.sv gold/rtl/if/hmb_rrf_if.sv gold/rtl/if/hmb_load_if.sv gold/rtl/common/hmb_ram_1rw.sv gold/rtl/rrf/hmb_rrf.sv gold/dv/mutants/hmb_rrf_eqy.sv --top hmb_rrf_eqy

[gate]
read_slang gate/rtl/pkg/hmb_pkg.sv gate/rtl/build/test/hmb_build_pkg.sv gate/rtl/if/hmb_rrf_if.sv gate/rtl/if/hmb_load_if.sv gate/rtl/common/hmb_ram_1rw.sv gate/rtl/rrf/hmb_rrf.sv gold/dv/mutants/hmb_rrf_eqy.sv --top hmb_rrf_eqy

[script]
prep -top hmb_rrf_eqy
flatten
memory -nomap

# The write enable of the RAM stays unmatched, so that its reset value is
# judged only in the cycles in which the RAM is enabled.
[match *]
gold-nomatch u_rrf.access_we
gold-nomatch u_rrf.u_ram.we
gate-nomatch u_rrf.access_we
gate-nomatch u_rrf.u_ram.we

# One partition for the whole file. Every matched net is then proved equal
# in each cycle and taken as equal in the cycles before, so the proof needs
# no cut through the arbiter.
[collect *]
group *

[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc yices
