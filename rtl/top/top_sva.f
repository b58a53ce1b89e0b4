rtl/top/hmb_ctrl_sva.sv
