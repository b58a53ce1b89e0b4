`verilator_config
// The tests reach only the testbench top's own signals, so the design stays
// private. Public access to every design net slows the model by about three
// orders of magnitude.
public_flat_rw -module "hmb_tb_top" -var "*"

// The TAP request flop is written by a power-on test.
public_flat_rw -module "hmb_tap_cdc" -var "req_tck_q"

// The chain check tests break a chain link by writing the force enable and
// value of chain_so, because Verilator's VPI does not apply a cocotb Force.
forceable -module "hmb_top" -var "chain_so"
public_flat_rw -module "hmb_top" -var "chain_so*"
