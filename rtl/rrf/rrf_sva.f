rtl/rrf/hmb_rrf_sva.sv
