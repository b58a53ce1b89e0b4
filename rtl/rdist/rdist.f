rtl/rdist/hmb_rdist_chain.sv
rtl/rdist/hmb_rdist.sv
