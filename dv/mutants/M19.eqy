# =============================================================================
# M19.eqy : chain head reset value against the unmutated file
# =============================================================================
# run.py links gold/ to the unmutated copy and gate/ to the mutated one.

[gold]
read_slang gold/rtl/pkg/hmb_pkg.sv gold/rtl/build/test/hmb_build_pkg.sv gold/rtl/rdist/hmb_rdist_chain.sv gold/dv/mutants/hmb_rdist_chain_eqy.sv --top hmb_rdist_chain_eqy

[gate]
read_slang gate/rtl/pkg/hmb_pkg.sv gate/rtl/build/test/hmb_build_pkg.sv gate/rtl/rdist/hmb_rdist_chain.sv gold/dv/mutants/hmb_rdist_chain_eqy.sv --top hmb_rdist_chain_eqy

[script]
prep -top hmb_rdist_chain_eqy
flatten
# the descriptor and header tables become logic, since sby takes no ROM here
memory

# The head registers stay unmatched, so that the head is proved equal in
# every cycle in which the chain shifts.
[match *]
gold-nomatch *.head
gold-nomatch *.u_chain.head
gate-nomatch *.head
gate-nomatch *.u_chain.head

# One partition for each streamer, which holds its shift register with the
# head. A split at the shift register would leave shift free in reset.
[collect *]
group g_chain?0?.*
group g_chain?1?.*
group g_chain?2?.*
group g_chain?3?.*

[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc yices
