rtl/ra1/hmb_ra1_pick.sv
rtl/ra1/hmb_ra1_rank.sv
rtl/ra1/hmb_ra1_extract.sv
rtl/ra1/hmb_ra1_publish.sv
rtl/ra1/hmb_ra1.sv
