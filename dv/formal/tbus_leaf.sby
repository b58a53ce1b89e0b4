# =============================================================================
# tbus_leaf.sby : test bus leaf ownership and order proof
# =============================================================================

[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang hmb_pkg.sv hmb_build_pkg.sv hmb_tbus_pkg.sv hmb_tbus_delay.sv hmb_tbus_leaf.sv hmb_tbus_leaf_formal.sv --top hmb_tbus_leaf_formal
prep -top hmb_tbus_leaf_formal

[files]
rtl/pkg/hmb_pkg.sv
rtl/build/test/hmb_build_pkg.sv
rtl/tbus/hmb_tbus_pkg.sv
rtl/tbus/hmb_tbus_delay.sv
rtl/tbus/hmb_tbus_leaf.sv
dv/formal/hmb_tbus_leaf_formal.sv
