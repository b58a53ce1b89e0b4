rtl/collar/hmb_collar.sv
