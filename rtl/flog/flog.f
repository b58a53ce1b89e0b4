rtl/flog/hmb_flog.sv
