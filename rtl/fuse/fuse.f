rtl/fuse/hmb_fuse.sv
