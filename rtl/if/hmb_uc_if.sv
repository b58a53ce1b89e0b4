// =============================================================================
// hmb_uc_if.sv : microcode store register port
// =============================================================================

interface hmb_uc_if;
  import hmb_pkg::*;

  logic              we;
  logic [ELEM_W-1:0] elem;
  logic              word;
  logic [      31:0] wdata;
  logic [      31:0] rdata;
  logic              ready;

  modport csr(output we, output elem, output word, output wdata, input rdata, input ready);

  modport seq(input we, input elem, input word, input wdata, output rdata, output ready);
endinterface
