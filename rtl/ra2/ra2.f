rtl/ra2/hmb_ra2_pkg.sv
rtl/ra2/hmb_ra2_eval.sv
rtl/ra2/hmb_ra2_wb.sv
rtl/ra2/hmb_ra2.sv
