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
  logic              program_ok;

  modport csr(
      output we,
      output elem,
      output word,
      output wdata,
      input rdata,
      input ready,
      input program_ok
  );

  modport seq(
      input we,
      input elem,
      input word,
      input wdata,
      output rdata,
      output ready,
      output program_ok
  );
endinterface
