rtl/seq/hmb_seq_pkg.sv
rtl/seq/hmb_seq_table.sv
rtl/seq/hmb_seq_ctx.sv
rtl/seq/hmb_seq.sv
