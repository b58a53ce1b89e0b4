// =============================================================================
// hmb_chain_if.sv : repair chain heads, tails and repair-done
// =============================================================================

interface hmb_chain_if;
  import hmb_pkg::*;

  logic [NUM_CHAINS-1:0] shift;
  logic [NUM_CHAINS-1:0] head;
  logic [NUM_CHAINS-1:0] tail;
  logic                  repair_done;

  modport rdist(output shift, output head, input tail, output repair_done);

  modport chains(input shift, input head, output tail, input repair_done);
endinterface
