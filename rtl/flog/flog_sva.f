rtl/flog/hmb_flog_sva.sv
