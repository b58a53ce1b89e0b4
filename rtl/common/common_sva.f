rtl/common/hmb_ram_sva.sv
