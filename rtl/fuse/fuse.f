rtl/fuse/hmb_fuse_sense.sv
rtl/fuse/hmb_fuse_merge.sv
rtl/fuse/hmb_fuse_prog.sv
rtl/fuse/hmb_fuse.sv
