# =============================================================================
# M88.eqy : held command BUSY reset value against the unmutated file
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

# The BUSY sampled with a command write stays unmatched. The wrapper brings it
# out as a matched probe while the command waits for the sequencer, the only
# time the register file reads it.
[match *]
gold-nomatch u_csr.cmd_busy_q
gate-nomatch u_csr.cmd_busy_q

# one partition for the whole unit instead of one per net
[collect *]
group *

[strategy sat]
use sat
depth 4
