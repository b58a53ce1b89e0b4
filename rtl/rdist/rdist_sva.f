rtl/rdist/hmb_rdist_sva.sv
