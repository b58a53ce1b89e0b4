rtl/agen/hmb_agen_sva.sv
