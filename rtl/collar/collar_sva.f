rtl/collar/hmb_collar_sva.sv
