rtl/tbus/hmb_tbus_sva.sv
