`verilator_config
// The bench reaches only the harness ports, so the wrappers stay private.
public_flat_rw -module "hmb_ram_tb" -var "*"
