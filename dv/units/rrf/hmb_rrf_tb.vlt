`verilator_config
// The bench reaches only the harness ports, so the units under test stay
// private and fast.
public_flat_rw -module "hmb_rrf_tb" -var "*"
