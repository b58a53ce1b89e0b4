rtl/access/hmb_apb.sv
rtl/access/hmb_csr.sv
rtl/access/hmb_tap.sv
