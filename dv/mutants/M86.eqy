# =============================================================================
# M86.eqy : microcode word select reset value against the unmutated file
# =============================================================================
# run.py links gold/ to the unmutated copy and gate/ to the mutated one.

[gold]
read_slang gold/rtl/pkg/hmb_pkg.sv gold/rtl/build/pnr/hmb_build_pkg.sv gold/rtl/if/hmb_reg_if.sv gold/rtl/if/hmb_run_if.sv gold/rtl/if/hmb_uc_if.sv gold/rtl/if/hmb_rrf_if.sv gold/rtl/if/hmb_load_if.sv gold/rtl/if/hmb_afail_if.sv gold/rtl/if/hmb_fuse_if.sv gold/rtl/if/hmb_diag_if.sv gold/rtl/access/hmb_csr_flog.sv gold/rtl/access/hmb_csr_uc.sv gold/rtl/access/hmb_csr_rrf.sv gold/rtl/access/hmb_csr.sv gold/dv/mutants/hmb_csr_eqy.sv --top hmb_csr_eqy

[gate]
read_slang gate/rtl/pkg/hmb_pkg.sv gate/rtl/build/pnr/hmb_build_pkg.sv gate/rtl/if/hmb_reg_if.sv gate/rtl/if/hmb_run_if.sv gate/rtl/if/hmb_uc_if.sv gate/rtl/if/hmb_rrf_if.sv gate/rtl/if/hmb_load_if.sv gate/rtl/if/hmb_afail_if.sv gate/rtl/if/hmb_fuse_if.sv gate/rtl/if/hmb_diag_if.sv gate/rtl/access/hmb_csr_flog.sv gate/rtl/access/hmb_csr_uc.sv gate/rtl/access/hmb_csr_rrf.sv gate/rtl/access/hmb_csr.sv gold/dv/mutants/hmb_csr_eqy.sv --top hmb_csr_eqy

[script]
prep -top hmb_csr_eqy
flatten
memory

# The word select, the store word and the readback register built from it,
# which drives uc.rdata and its names in the register file, stay unmatched.
# The wrapper compares the select with a write and brings out the select of a
# read in flight as a matched probe.
[match *]
gold-nomatch u_csr.u_uc.uc_word_q
gold-nomatch uc.word
gold-nomatch store_word
gold-nomatch readback_q
gold-nomatch uc.rdata
gold-nomatch u_csr.u_uc.done_word
gold-nomatch u_csr.uc_word
gate-nomatch u_csr.u_uc.uc_word_q
gate-nomatch uc.word
gate-nomatch store_word
gate-nomatch readback_q
gate-nomatch uc.rdata
gate-nomatch u_csr.u_uc.done_word
gate-nomatch u_csr.uc_word

# one partition for the whole unit instead of one per net
[collect *]
group *

[strategy sat]
use sat
depth 4
