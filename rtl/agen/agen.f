rtl/agen/hmb_agen.sv
