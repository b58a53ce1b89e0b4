rtl/if/hmb_reg_if.sv
rtl/if/hmb_tbus_if.sv
rtl/if/hmb_collar_bus_if.sv
rtl/if/hmb_collar_if.sv
rtl/if/hmb_chain_if.sv
rtl/if/hmb_slot_if.sv
rtl/if/hmb_afail_if.sv
rtl/if/hmb_fault_if.sv
rtl/if/hmb_report_if.sv
rtl/if/hmb_rrf_if.sv
rtl/if/hmb_uc_if.sv
rtl/if/hmb_run_if.sv
rtl/if/hmb_load_if.sv
rtl/if/hmb_fuse_if.sv
rtl/if/hmb_diag_if.sv
