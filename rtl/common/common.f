rtl/common/hmb_sync.sv
rtl/common/hmb_ram_1rw.sv
rtl/common/hmb_ram_1r1w.sv
