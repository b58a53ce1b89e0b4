`verilator_config
// The bench reaches only the harness ports, so the scheduler stays private.
public_flat_rw -module "hmb_sched_tb" -var "*"
