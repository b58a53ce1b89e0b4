rtl/seq/hmb_seq_sva.sv
rtl/seq/hmb_seq_diag_sva.sv
