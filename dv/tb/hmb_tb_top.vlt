`verilator_config
// The tests reach only the testbench top's own signals, so the design stays
// private. Public access to every design net slows the model by about three
// orders of magnitude.
public_flat_rw -module "hmb_tb_top" -var "*"

// The TAP request flop is written by a power-on test.
public_flat_rw -module "hmb_tap_cdc" -var "req_tck_q"
