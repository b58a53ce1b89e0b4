# =============================================================================
# M71.eqy : chain finished reset value against the unmutated file
# =============================================================================
# run.py links gold/ to the unmutated copy and gate/ to the mutated one.

[gold]
read_slang gold/rtl/pkg/hmb_pkg.sv gold/rtl/build/test/hmb_build_pkg.sv gold/rtl/if/hmb_load_if.sv gold/rtl/if/hmb_fuse_if.sv gold/rtl/if/hmb_rrf_if.sv gold/rtl/if/hmb_chain_if.sv gold/rtl/rdist/hmb_rdist_chain.sv gold/rtl/rdist/hmb_rdist.sv gold/dv/mutants/hmb_rdist_eqy.sv --top hmb_rdist_eqy

[gate]
read_slang gate/rtl/pkg/hmb_pkg.sv gate/rtl/build/test/hmb_build_pkg.sv gate/rtl/if/hmb_load_if.sv gate/rtl/if/hmb_fuse_if.sv gate/rtl/if/hmb_rrf_if.sv gate/rtl/if/hmb_chain_if.sv gate/rtl/rdist/hmb_rdist_chain.sv gate/rtl/rdist/hmb_rdist.sv gold/dv/mutants/hmb_rdist_eqy.sv --top hmb_rdist_eqy

[script]
prep -top hmb_rdist_eqy
flatten
# the descriptor and header tables become logic, since sby takes no ROM here
memory

# The finished flags of the streamers and the completion flags they set stay
# unmatched. The probe of hmb_rdist_eqy.sv is matched in their place.
[match *]
gold-nomatch u_rdist.g_chain*.u_chain.finished
gold-nomatch u_rdist.chain_finished
gold-nomatch u_rdist.chain_done
gate-nomatch u_rdist.g_chain*.u_chain.finished
gate-nomatch u_rdist.chain_finished
gate-nomatch u_rdist.chain_done

# one partition for the whole unit instead of one per net
[collect *]
group *

[strategy sat]
use sat
depth 4
