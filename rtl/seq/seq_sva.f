rtl/seq/hmb_seq_sva.sv
