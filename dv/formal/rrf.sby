# =============================================================================
# rrf.sby : repair register file arbiter proof
# =============================================================================

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang hmb_pkg.sv hmb_build_pkg.sv hmb_rrf_if.sv hmb_load_if.sv hmb_ram_1rw.sv hmb_rrf.sv hmb_rrf_formal.sv --top hmb_rrf_formal
prep -top hmb_rrf_formal

[files]
rtl/pkg/hmb_pkg.sv
rtl/build/test/hmb_build_pkg.sv
rtl/if/hmb_rrf_if.sv
rtl/if/hmb_load_if.sv
rtl/common/hmb_ram_1rw.sv
rtl/rrf/hmb_rrf.sv
dv/formal/hmb_rrf_formal.sv
