rtl/fuse/hmb_fuse_sva.sv
