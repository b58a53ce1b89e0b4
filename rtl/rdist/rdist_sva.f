rtl/rdist/hmb_rdist_sva.sv
rtl/rdist/hmb_rdist_load_sva.sv
