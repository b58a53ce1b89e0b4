# =============================================================================
# tap_cdc.sby : TAP crossing handshake proof
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 60
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang hmb_pkg.sv hmb_build_pkg.sv hmb_tap_pkg.sv hmb_reg_if.sv hmb_sync.sv hmb_tap_cdc.sv hmb_tap_cdc_formal.sv --top hmb_tap_cdc_formal
prep -top hmb_tap_cdc_formal

[files]
rtl/pkg/hmb_pkg.sv
rtl/build/test/hmb_build_pkg.sv
rtl/access/hmb_tap_pkg.sv
rtl/if/hmb_reg_if.sv
rtl/common/hmb_sync.sv
rtl/access/hmb_tap_cdc.sv
dv/formal/hmb_tap_cdc_formal.sv
