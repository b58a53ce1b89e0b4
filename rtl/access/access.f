rtl/access/hmb_tap_pkg.sv
rtl/access/hmb_apb.sv
rtl/access/hmb_csr.sv
rtl/access/hmb_csr_flog.sv
rtl/access/hmb_csr_uc.sv
rtl/access/hmb_csr_rrf.sv
rtl/access/hmb_tap_fsm.sv
rtl/access/hmb_tap_cdc.sv
rtl/access/hmb_tap.sv
