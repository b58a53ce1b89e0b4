# =============================================================================
# M51.eqy : walk request after the RRF write against the unmutated file
# =============================================================================
# run.py links gold/ to the unmutated copy and gate/ to the mutated one.

[gold]
read_slang gold/rtl/pkg/hmb_pkg.sv gold/rtl/build/test/hmb_build_pkg.sv gold/rtl/sched/hmb_sched_ffs.sv gold/rtl/sched/hmb_sched_pick.sv gold/rtl/sched/hmb_sched_walk.sv gold/dv/mutants/hmb_sched_walk_eqy.sv --top hmb_sched_walk_eqy

[gate]
read_slang gate/rtl/pkg/hmb_pkg.sv gate/rtl/build/test/hmb_build_pkg.sv gate/rtl/sched/hmb_sched_ffs.sv gate/rtl/sched/hmb_sched_pick.sv gate/rtl/sched/hmb_sched_walk.sv gold/dv/mutants/hmb_sched_walk_eqy.sv --top hmb_sched_walk_eqy

[script]
prep -top hmb_sched_walk_eqy
flatten
memory

# The walk state, the request, the write enable and the port ownership stay
# unmatched, so that the request and write enable left by the write state are
# judged only in the states that own the port. They can differ outside those
# states for any number of cycles, so the proof is PDR.
[match *]
gold-nomatch *walk_state
gold-nomatch walking
gold-nomatch walk_req
gold-nomatch walk_we
gold-nomatch *u_walk.port_own
gold-nomatch *u_walk.rrf_req
gold-nomatch *u_walk.rrf_we
gate-nomatch *walk_state
gate-nomatch walking
gate-nomatch walk_req
gate-nomatch walk_we
gate-nomatch *u_walk.port_own
gate-nomatch *u_walk.rrf_req
gate-nomatch *u_walk.rrf_we

# one partition for the whole walker
[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
