rtl/tbus/hmb_tbus_pkg.sv
rtl/tbus/hmb_tbus_delay.sv
rtl/tbus/hmb_tbus_leaf.sv
rtl/tbus/hmb_tbus.sv
