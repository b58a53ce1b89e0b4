rtl/rrf/hmb_rrf.sv
