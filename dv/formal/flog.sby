# =============================================================================
# flog.sby : fail log count and write proof
# =============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang hmb_pkg.sv hmb_build_pkg.sv hmb_slot_if.sv hmb_afail_if.sv hmb_diag_if.sv hmb_ram_1r1w.sv hmb_flog.sv hmb_flog_formal.sv --top hmb_flog_formal
prep -top hmb_flog_formal

[files]
rtl/pkg/hmb_pkg.sv
rtl/build/test/hmb_build_pkg.sv
rtl/if/hmb_slot_if.sv
rtl/if/hmb_afail_if.sv
rtl/if/hmb_diag_if.sv
rtl/common/hmb_ram_1r1w.sv
rtl/flog/hmb_flog.sv
dv/formal/hmb_flog_formal.sv
