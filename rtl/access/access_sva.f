rtl/access/hmb_access_sva.sv
rtl/access/hmb_csr_sva.sv
rtl/access/hmb_tap_cdc_sva.sv
