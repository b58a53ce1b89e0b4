rtl/ra2/hmb_ra2_sva.sv
