rtl/ra1/hmb_ra1_sva.sv
